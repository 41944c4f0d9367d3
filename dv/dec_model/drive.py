"""Noise sessions driven through the block model."""

from . import regmap as rm


def slot_of(build, index):
    """A (source, slot) of its own for every map index."""
    return index % build.n_src, (index // build.n_src) % build.n_slots


def program(model, noise, cycle, timeout=0, decode_limit=0, slots=None):
    """Write the map and configuration of a noise session, then START. Returns the next cycle."""
    geom = noise.geom
    slots = slots or {index: slot_of(model.build, index) for index in range(geom.n_qubits)}
    for index in range(geom.n_qubits):
        seq = noise.data_seq[index] if index < geom.n_data else noise.first_seq[index]
        source, slot = slots[index]
        model.write(cycle, rm.map_addr(index), rm.map_entry(seq, source, slot))
        cycle += 1
    for addr, value in ((rm.REG_CONFIG, noise.basis), (rm.REG_N_ROUNDS, noise.n_rounds),
                        (rm.REG_ROUND_TIMEOUT, timeout), (rm.REG_DECODE_LIMIT, decode_limit)):
        model.write(cycle, addr, value)
        cycle += 1
    model.write(cycle, rm.REG_CTRL, rm.CTRL_START)
    return cycle + 4


def feed(model, noise, cycle, period=16, slots=None):
    """Send every round's records, one round per period, then the data row.

    A record taken out of noise.records is simply not sent. Returns the next cycle.
    """
    geom = noise.geom
    slots = slots or {index: slot_of(model.build, index) for index in range(geom.n_qubits)}
    by_round = [[] for _ in range(noise.n_rounds)]
    for index in range(geom.n_data, geom.n_qubits):
        for seq, state in noise.records[index]:
            by_round[(seq - noise.first_seq[index]) % rm.SEQ_MOD].append((index, seq, state))
    for records in by_round:
        for index, seq, state in records:
            model.record(cycle, *slots[index], seq, state)
        cycle += period
    for q in range(geom.n_data):
        for seq, state in noise.records.get(q, ()):
            model.record(cycle, *slots[q], seq, state)
    model.advance(cycle + 1)
    return cycle + 2
