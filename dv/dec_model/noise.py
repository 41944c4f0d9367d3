"""Phenomenological noise sessions."""

from dataclasses import dataclass

import numpy as np

from .geometry import TYPES, parity
from .regmap import SEQ_MOD


@dataclass
class NoiseSession:
    geom: object
    basis: int
    n_rounds: int
    p: float
    anc: list
    data: list
    true_logical: int
    first_seq: list
    data_seq: list
    records: dict
    errors: list

    def ancilla_bits(self, t, k):
        return [self.anc[r][t][k] for r in range(self.n_rounds)]


def _per_qubit(value, count, rng):
    if value is None:
        return [int(s) for s in rng.integers(0, SEQ_MOD, count)]
    if isinstance(value, int):
        return [value % SEQ_MOD] * count
    return [int(s) % SEQ_MOD for s in value]


def make_noise_session(geom, basis, n_rounds, p, rng, first_seq=None, data_seq=None):
    """Data errors before every round, measurement errors on every ancilla and data bit.

    first_seq is indexed by the map index of the ancilla (the data entries are not
    used), data_seq by the data qubit; a single int gives every qubit the same number.
    """
    if not isinstance(rng, np.random.Generator):
        rng = np.random.default_rng(rng)
    n = geom.n_data
    other = 1 - basis

    def flips(count):
        value = 0
        for index in np.flatnonzero(rng.random(count) < p):
            value |= 1 << int(index)
        return value

    logical = int(rng.integers(2))
    reference = [int(b) for b in rng.integers(0, 2, geom.n_stab)]

    # Error of each type: the data mask that flips that type's stabilizers
    error = [0, 0]
    anc = []
    history = []
    for _ in range(n_rounds):
        for t in TYPES:
            error[t] ^= flips(n)
        history.append(tuple(error))
        row = [[], []]
        for t in TYPES:
            noise = flips(geom.n_stab)
            for k, support in enumerate(geom.support_mask[t]):
                value = parity(error[t] & support) ^ (noise >> k & 1)
                row[t].append(value ^ (reference[k] if t == other else 0))
        anc.append(row)

    # Final readout in the basis of a prepared logical eigenstate
    readout = error[basis] ^ flips(n) ^ (geom.logical_mask[other] if logical else 0)
    data = [readout >> q & 1 for q in range(n)] if n_rounds > 0 else []

    first = _per_qubit(first_seq, geom.n_qubits, rng)
    final = _per_qubit(data_seq, n, rng)
    records = {}
    for t in TYPES:
        for k in range(geom.n_stab):
            index = geom.qubit_index(t, k)
            records[index] = [((first[index] + r) % SEQ_MOD, anc[r][t][k])
                              for r in range(n_rounds)]
    for q, bit in enumerate(data):
        records[q] = [(final[q], bit)]
    return NoiseSession(geom, basis, n_rounds, p, anc, data, logical, first, final, records,
                        history)
