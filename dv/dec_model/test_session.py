"""Sessions worked by hand from the specification notes."""

import pytest

from . import regmap as rm
from .drive import feed, program, slot_of
from .geometry import SPACE_DIRS, TYPES, Geometry, BOUNDARY
from .noise import make_noise_session
from .records import unpack_record
from .session import LARGE, SMALL, DecBuild, DecoderModel


def quiet(geom, basis, n_rounds, seed=0, **kwargs):
    return make_noise_session(geom, basis, n_rounds, 0.0, seed, **kwargs)


def rebuild(noise):
    """Records again after the bits were edited by hand."""
    geom = noise.geom
    for t in TYPES:
        for k in range(geom.n_stab):
            index = geom.qubit_index(t, k)
            noise.records[index] = [((noise.first_seq[index] + r) % rm.SEQ_MOD, noise.anc[r][t][k])
                                    for r in range(noise.n_rounds)]
    for q, bit in enumerate(noise.data):
        noise.records[q] = [(noise.data_seq[q], bit)]
    return noise


def run(model, noise, cycle=0, **kwargs):
    cycle = program(model, noise, cycle, **kwargs)
    session = model.sessions()[-1]
    cycle = feed(model, noise, cycle)
    return session, cycle


def partition(rounds, d):
    """Committed rounds of each decode: 2D rows slide by D, the last row commits all."""
    commits, window = [], []
    for index, r in enumerate(rounds):
        window.append(r)
        if index == len(rounds) - 1:
            commits.append(window)
        elif len(window) == 2 * d:
            commits.append(window[:d])
            window = window[d:]
    return [(c[0], c[-1]) for c in commits]


def type_rounds(t, basis, n_rounds):
    return list(range(n_rounds + 1)) if t == basis else list(range(1, n_rounds))


def boundary_qubit(geom, t, k):
    """Data qubit of the first space direction of k that reaches B, or None."""
    for direction in SPACE_DIRS:
        if geom.nbr[t][k][direction] == BOUNDARY:
            return geom.data[t][k][direction]
    return None


def expect_flips(model, session, geom, t, basis, n_rounds, at_round, qubit):
    """One commit of type t carries the flip of qubit at at_round, every other none."""
    commits = model.commits(session, t)
    spans = partition(type_rounds(t, basis, n_rounds), geom.d)
    assert [(c.first_round, c.last_round) for c in commits] == spans
    assert [c.last for c in commits] == [0] * (len(spans) - 1) + [1]
    for c in commits:
        hit = qubit is not None and c.first_round <= at_round <= c.last_round
        assert c.flips == ((1 << qubit) if hit else 0), (t, at_round, qubit, c)
        assert c.logical_flip == int(hit and qubit in geom.logical[t])
        assert c.session == session and c.stab_type == t and not c.overrun
    assert model.frames(t) == (0 if qubit is None else 1 << qubit)


@pytest.mark.parametrize("d", [3, 5, 7])
def test_one_data_error_on_every_qubit(d):
    geom = Geometry(d)
    model = DecoderModel(DecBuild(d, 7, 16))
    n_rounds = 2 * d + 1
    cycle = 0
    count = 0
    for basis in (0, 1):
        for t in TYPES:
            last = n_rounds if t == basis else n_rounds - 1
            for at_round in sorted({0, 1, d - 1, d, d + 1, last}):
                for q in range(geom.n_data):
                    noise = quiet(geom, basis, n_rounds, seed=q)
                    for r in range(at_round, n_rounds):
                        for k, support in enumerate(geom.support[t]):
                            noise.anc[r][t][k] ^= int(q in support)
                    if t == basis:
                        noise.data[q] ^= 1
                    session, cycle = run(model, rebuild(noise), cycle)

                    # The reference round of the other type hides its error
                    holders = [k for k in range(geom.n_stab) if q in geom.support[t][k]]
                    fixed = q if len(holders) == 2 else boundary_qubit(geom, t, holders[0])
                    if t != basis and at_round == 0:
                        fixed = None
                    expect_flips(model, session, geom, t, basis, n_rounds, at_round, fixed)
                    expect_flips(model, session, geom, 1 - t, basis, n_rounds, -1, None)
                    end = model.end_record(session)
                    assert end.outcome_valid and end.outcome == noise.true_logical
                    assert end.flags == 0 and end.rounds == n_rounds and end.basis == basis
                    count += 1
    print(f"D={d}: {count} sessions with one data error, every correction as worked by hand")


@pytest.mark.parametrize("d", [3, 5, 7])
def test_one_measurement_error_on_every_ancilla(d):
    geom = Geometry(d)
    model = DecoderModel(DecBuild(d, 7, 16))
    n_rounds = 2 * d + 1
    cycle = 0
    for basis in (0, 1):
        for t in TYPES:
            for at_round in (0, d - 1, d, n_rounds - 1):
                for k in range(geom.n_stab):
                    noise = quiet(geom, basis, n_rounds, seed=k)
                    noise.anc[at_round][t][k] ^= 1
                    session, cycle = run(model, rebuild(noise), cycle)

                    # Only the other type's first and last rows see one defect
                    fixed = None
                    row_round = at_round
                    if t != basis and at_round in (0, n_rounds - 1):
                        fixed = boundary_qubit(geom, t, k)
                        row_round = max(at_round, 1)
                    expect_flips(model, session, geom, t, basis, n_rounds, row_round, fixed)
                    end = model.end_record(session)
                    assert end.outcome_valid and end.outcome == noise.true_logical and end.flags == 0


@pytest.mark.parametrize("build", [SMALL, DecBuild(5, 7, 16)])
@pytest.mark.parametrize("basis", [0, 1])
def test_single_round_session(build, basis):
    model = DecoderModel(build)
    geom = model.geom
    for q in (None, 0, geom.n_data - 1):
        noise = quiet(geom, basis, 1, seed=3)
        if q is not None:
            noise.data[q] ^= 1
        session, _ = run(model, rebuild(noise))
        end = model.end_record(session)
        assert end is not None and end.outcome_valid and end.rounds == 1
        assert end.outcome == noise.true_logical
        assert model.commits(session, 1 - basis) == []
        commits = model.commits(session, basis)
        assert [(c.first_round, c.last_round, c.last) for c in commits] == [(0, 1, 1)]


def test_lost_record_is_filled_by_the_next_round():
    geom = Geometry(3)
    model = DecoderModel(SMALL)
    noise = quiet(geom, 1, 6, seed=5)
    lost = geom.qubit_index(0, 2)
    noise.records[lost] = [rec for r, rec in enumerate(noise.records[lost]) if r != 2]
    session, _ = run(model, noise, timeout=200)
    end = model.end_record(session)
    assert end.outcome_valid and end.outcome == noise.true_logical
    assert end.flag_names() == ["MISSING"]
    assert model.counters()["MISSING"] == 1 and model.error() == 1 << rm.ERR_END
    for t in TYPES:
        assert all(c.flips == 0 for c in model.commits(session, t))


def test_lost_record_of_a_changed_bit_decodes_as_a_measurement_error():
    geom = Geometry(5)
    model = DecoderModel(DecBuild(5, 7, 16))
    noise = quiet(geom, 1, 10, seed=6)
    q = 12
    for r in range(4, 10):
        for k, support in enumerate(geom.support[1]):
            noise.anc[r][1][k] ^= int(q in support)
    noise.data[q] ^= 1
    rebuild(noise)
    holder = geom.qubit_index(1, next(k for k in range(geom.n_stab) if q in geom.support[1][k]))
    noise.records[holder] = [rec for r, rec in enumerate(noise.records[holder]) if r != 4]
    session, _ = run(model, noise)
    end = model.end_record(session)
    assert end.outcome == noise.true_logical and end.flag_names() == ["MISSING"]
    assert model.frames(1) == 1 << q


def records_of(noise, slots):
    """Every record of a noise session as (index, source, slot, seq, state) by round."""
    geom = noise.geom
    rounds = [[(i, *slots[i], *noise.records[i][r]) for i in range(geom.n_data, geom.n_qubits)]
              for r in range(noise.n_rounds)]
    data = [(q, *slots[q], *noise.records[q][0]) for q in range(geom.n_data)]
    return rounds, data


def test_start_delay_silent_source_and_skew():
    geom = Geometry(3)
    model = DecoderModel(SMALL)
    slots = {i: slot_of(SMALL, i) for i in range(geom.n_qubits)}
    timeout = 200

    # A long wait from START to the first records costs nothing
    noise = quiet(geom, 0, 4, seed=8)
    cycle = program(model, noise, 0, timeout=timeout)
    session = model.sessions()[-1]
    feed(model, noise, cycle + 5000)
    end = model.end_record(session)
    assert end.outcome_valid and end.flags == 0 and sum(model.counters().values()) == model.counters()["DECODES"]

    # A silent source: its ancillas fill at each round's timeout
    noise = quiet(geom, 0, 4, seed=9)
    slots[4] = (2, 3)
    silent = {i for i in range(geom.n_data, geom.n_qubits) if slots[i][0] == 4}
    assert silent and all(slots[q][0] != 4 for q in range(geom.n_data))
    assert len(set(slots.values())) == len(slots)
    cycle = program(model, noise, 10000, timeout=timeout, slots=slots)
    session = model.sessions()[-1]
    rounds, data = records_of(noise, slots)
    missing_before = model.counters()["MISSING"]
    for r, records in enumerate(rounds):
        for index, source, slot, seq, state in records:
            if index not in silent:
                model.record(cycle, source, slot, seq, state)
        cycle += 1000
    cycle -= 990
    for index, source, slot, seq, state in data:
        model.record(cycle, source, slot, seq, state)
    model.advance(cycle + 1000)
    end = model.end_record(session)
    assert end.outcome_valid and end.outcome == noise.true_logical
    assert end.flag_names() == ["MISSING", "TIMEOUT"]
    assert model.counters()["MISSING"] - missing_before == len(silent) * 4

    # Skew just under the timeout is placed, just over it is STALE
    for late, expected in ((timeout - 20, []), (timeout + 20, ["STALE", "MISSING", "TIMEOUT"])):
        noise = quiet(geom, 1, 3, seed=10)
        cycle = program(model, noise, cycle + 100, timeout=timeout, slots=slots)
        session = model.sessions()[-1]
        rounds, data = records_of(noise, slots)
        held = rounds[0][0]
        for r, records in enumerate(rounds):
            for record in records:
                if record is not held:
                    model.record(cycle, *record[1:])
            if r == 0:
                model.record(cycle + late, *held[1:])
            cycle += 1000
        cycle -= 990
        for record in data:
            model.record(cycle, *record[1:])
        model.advance(cycle + 1000)
        end = model.end_record(session)
        assert end.outcome_valid and end.outcome == noise.true_logical
        assert end.flag_names() == sorted(expected, key=rm.FLAG_NAMES.index)


def test_sequence_rules():
    geom = Geometry(3)
    model = DecoderModel(SMALL)
    slots = {i: slot_of(SMALL, i) for i in range(geom.n_qubits)}

    # Different first numbers, one ancilla across the wrap of 2^16
    first = [(1000 * i + 7) % rm.SEQ_MOD for i in range(geom.n_qubits)]
    first[geom.n_data] = rm.SEQ_MOD - 2
    old = quiet(geom, 1, 5, seed=11, first_seq=first, data_seq=500)
    session, cycle = run(model, old)
    assert model.end_record(session).flags == 0

    noise = quiet(geom, 1, 5, seed=12, first_seq=first, data_seq=900)
    cycle = program(model, noise, cycle + 10)
    session = model.sessions()[-1]
    rounds, data = records_of(noise, slots)

    # Reset measurements of every qubit, then a late data record of the last session
    for index in range(geom.n_qubits):
        seq = noise.data_seq[index] - 1 if index < geom.n_data else noise.first_seq[index] - 1
        model.record(cycle, *slots[index], seq % rm.SEQ_MOD, 1)
        cycle += 1
    for q in range(geom.n_data):
        model.record(cycle, *slots[q], 500, 1)
    cycle += 1
    before = dict(model.counters())
    for records in rounds:
        for record in records:
            model.record(cycle, *record[1:])
        cycle += 20
    for record in data:
        model.record(cycle, *record[1:])

    # A record after the last round is ignored too
    model.record(cycle + 1, *rounds[0][0][1:3], (noise.first_seq[rounds[0][0][0]] + 5) % rm.SEQ_MOD, 1)
    model.advance(cycle + 5)
    end = model.end_record(session)
    assert end.outcome_valid and end.outcome == noise.true_logical and end.flags == 0
    assert {k: v for k, v in model.counters().items() if k != "DECODES"} == \
        {k: v for k, v in before.items() if k != "DECODES"}


def test_stale_early_duplicate():
    geom = Geometry(3)
    model = DecoderModel(SMALL)
    slots = {i: slot_of(SMALL, i) for i in range(geom.n_qubits)}
    noise = quiet(geom, 0, 8, seed=13)
    cycle = program(model, noise, 0)
    session = model.sessions()[-1]
    rounds, data = records_of(noise, slots)
    index, source, slot, _, _ = rounds[0][0]
    base = noise.first_seq[index]
    model.record(cycle, source, slot, base, 0)
    model.record(cycle + 1, source, slot, base, 0)
    model.record(cycle + 2, source, slot, (base + 4) % rm.SEQ_MOD, 0)
    assert model.counters()["DUPLICATE"] == 1 and model.counters()["EARLY"] == 1
    cycle += 10
    for records in rounds:
        for record in records:
            model.record(cycle, *record[1:])
        cycle += 20
    model.record(cycle, source, slot, base, 0)
    model.record(cycle, *data[0][1:])
    model.record(cycle + 1, *data[0][1:])
    for record in data[1:]:
        model.record(cycle + 2, *record[1:])
    model.advance(cycle + 10)
    counts = model.counters()
    assert (counts["STALE"], counts["EARLY"], counts["DUPLICATE"], counts["MISSING"]) == (1, 1, 3, 0)
    end = model.end_record(session)
    assert end.flag_names() == ["STALE", "EARLY", "DUPLICATE"]
    assert model.error() == (1 << rm.ERR_STALE | 1 << rm.ERR_EARLY | 1 << rm.ERR_DUPLICATE
                             | 1 << rm.ERR_END)


@pytest.mark.parametrize("build", [SMALL, LARGE])
def test_one_record_completes_several_rounds(build):
    geom = Geometry(build.d)
    slots = {i: slot_of(build, i) for i in range(geom.n_qubits)}
    a, b, again = geom.n_data, geom.n_data + geom.n_stab, geom.n_data + 1
    for lag in range(6):
        model = DecoderModel(build)
        noise = quiet(geom, 1, 8, seed=17, first_seq=0, data_seq=0)
        t0 = program(model, noise, 0) + 6
        session = model.sessions()[-1]

        # a loses rounds 0 to 2 and b rounds 4 to 6, and round 3 of another comes twice
        sends = [(t0 + 100 * r, i, r) for i in range(geom.n_data, geom.n_qubits) for r in range(8)
                 if not (i == a and r < 3) and not (i == b and 4 <= r <= 6)]
        sends = [(t0 + 330 if (i, r) == (a, 3) else t0 + 330 + lag if (i, r) == (b, 7) else c, i, r)
                 for c, i, r in sends]
        sends += [(t0 + 331 + lag, again, 3)] + [(t0 + 850, q, 0) for q in range(geom.n_data)]
        for cycle, index, r in sorted(sends):
            model.record(cycle, *slots[index], r, 0)
        model.advance(t0 + 2000)

        # Records of a's cycle see round 0 as the oldest, those after it round 4
        end = model.end_record(session)
        counts = model.counters()
        if lag == 0:
            assert end is None and model.read(t0 + 2000, rm.REG_ROUNDS)[0] == 4
            assert (counts["EARLY"], counts["DUPLICATE"], counts["STALE"]) == (1, 0, 1)
        else:
            assert end.outcome_valid and end.rounds == 8 and end.flag_names() == ["STALE", "MISSING"]
            assert (counts["EARLY"], counts["STALE"], counts["MISSING"]) == (0, 1, 6)


def test_registers_and_reset():
    model = DecoderModel(LARGE)
    assert model.read(0, rm.REG_ID) == (0x45545144, "OKAY")
    assert model.read(0, rm.REG_BUILD) == (0x11100707, "OKAY")
    assert model.read(0, 0x002) == (0, "SLVERR")
    assert model.read(0, 0x030) == (0, "SLVERR")
    assert model.read(0, 0x05C) == (0, "SLVERR")
    assert model.read(0, 0x088) == (0, "SLVERR")
    assert model.read(0, rm.map_addr(97)) == (0, "SLVERR")
    assert model.write(1, rm.map_addr(96), 0xFFFF_FFFF) == "OKAY"
    assert model.read(2, rm.map_addr(96)) == (0x807F_FFFF, "OKAY")
    assert model.write(3, rm.REG_ID, 5) == "OKAY" and model.read(3, rm.REG_ID)[0] == rm.BLOCK_ID
    assert model.write(4, rm.REG_N_ROUNDS, 0x1234_5678) == "OKAY"
    assert model.read(5, rm.REG_N_ROUNDS)[0] == 0x34_5678
    model.write(5, rm.REG_N_ROUNDS, 0)

    # START and STOP, settings locked in between
    assert model.write(10, rm.REG_CTRL, rm.CTRL_START | rm.CTRL_STOP) == "OKAY"
    assert model.sessions() == []
    model.write(11, rm.REG_CTRL, rm.CTRL_START)
    assert model.read(12, rm.REG_STATUS)[0] == 1 and model.read(12, rm.REG_SESSION)[0] == 1
    assert model.write(13, rm.REG_CONFIG, 1) == "SLVERR" and model.read(13, rm.REG_CONFIG)[0] == 0
    assert model.write(13, rm.map_addr(0), 1) == "SLVERR"
    model.write(14, rm.REG_CTRL, rm.CTRL_START)
    assert model.sessions() == [1]
    model.write(15, rm.REG_IRQ_ENABLE, 0xFF)
    model.write(16, rm.REG_CTRL, rm.CTRL_STOP)
    end = model.end_record(1)
    assert end.flag_names() == ["STOPPED"] and not end.outcome_valid and end.rounds == 0
    assert unpack_record(end.pack()) == end
    assert model.error() == 1 << rm.ERR_END and model.irq() == 1
    model.write(17, rm.REG_ERROR, 1 << rm.ERR_END)
    assert model.error() == 0 and model.irq() == 0

    # Reset ends the session without an end record
    model.write(20, rm.REG_CTRL, rm.CTRL_START)
    model.reset(30)
    assert model.end_record(2) is None
    assert model.read(31, rm.REG_SESSION)[0] == 0 and model.read(31, rm.REG_STATUS)[0] == 0
    assert model.read(31, rm.map_addr(96))[0] == 0 and model.read(31, rm.REG_IRQ_ENABLE)[0] == 0


def test_decode_limit_overruns_every_decode():
    geom = Geometry(3)
    model = DecoderModel(SMALL)
    noise = make_noise_session(geom, 1, 9, 0.03, 14)
    session, _ = run(model, noise, decode_limit=8)
    made = [len(model.commits(session, t)) for t in TYPES]
    assert made == [2, 3]
    for t in TYPES:
        assert all(c.overrun and c.flips == 0 for c in model.commits(session, t))
        assert model.frames(t) == 0
    end = model.end_record(session)
    assert "OVERRUN" in end.flag_names() and model.counters()["OVERRUN"] == 5
    data_parity = sum(noise.data[q] for q in geom.logical[1]) % 2
    assert end.outcome == end.data_parity == data_parity and end.frame_parity == 0


def test_stop_prefix_and_backlog():
    geom = Geometry(3)
    slots = {i: slot_of(SMALL, i) for i in range(geom.n_qubits)}

    # Engines that never finish: 2D rows in the window, 2D in the FIFO, then BACKLOG
    model = DecoderModel(SMALL, decode_cycles=10 ** 9)
    noise = quiet(geom, 1, 20, seed=15)
    cycle = program(model, noise, 0)
    session = model.sessions()[-1]
    rounds, _ = records_of(noise, slots)
    for records in rounds:
        for record in records:
            model.record(cycle, *record[1:])
        cycle += 10
    model.advance(cycle)
    end = model.end_record(session, 0, 0)
    assert end.flag_names() == ["BACKLOG"] and not end.outcome_valid
    assert end.rounds == 13
    assert model.error() & 1 << rm.ERR_BACKLOG
    # The full lists hold every decode that the rows before the full FIFO give
    assert [len(model.commits(session, t)) for t in TYPES] == [2, 3]
    assert model.counters()["DECODES"] == 0

    # STOP after a few rounds of a run-until-STOP session
    model = DecoderModel(SMALL)
    noise = quiet(geom, 0, 8, seed=16)
    rounds, _ = records_of(noise, slots)
    noise.n_rounds = 0
    cycle = program(model, noise, 0)
    session = model.sessions()[-1]
    for r in range(8):
        for index, source, slot, seq, state in rounds[r]:
            model.record(cycle, source, slot, seq, state)
        cycle += 10
    model.write(cycle, rm.REG_CTRL, rm.CTRL_STOP)
    end = model.end_record(session)
    assert end.flag_names() == ["STOPPED"] and end.rounds == 8
    assert [(c.first_round, c.last_round) for c in model.commits(session, 0)] == [(0, 2)]
    assert [(c.first_round, c.last_round) for c in model.commits(session, 1)] == [(1, 3)]
