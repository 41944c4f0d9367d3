"""Code geometry against stim's rotated memory circuits."""

import pytest
import stim

from .geometry import BOUNDARY, DIR_NE, DIR_NW, DIR_SE, DIR_SW, NONE, TYPE_X, TYPE_Z, TYPES, \
    Geometry

# Plaquette offset of each space direction in stim coordinates
STIM_STEP = {DIR_NW: (-2, -2), DIR_NE: (2, -2), DIR_SW: (-2, 2), DIR_SE: (2, 2)}


def stim_layout(d, basis):
    """Stabilizers, types and logical of a generated circuit, in data (row, col) terms."""
    circuit = stim.Circuit.generated(f"surface_code:rotated_memory_{basis}", distance=d, rounds=3)
    coords = {q: tuple(int(v) for v in xy) for q, xy in circuit.get_final_qubit_coordinates().items()}
    hadamard, ancillas, partners, measured, observable = set(), set(), {}, [], set()
    for op in circuit.flattened():
        targets = [t.value for t in op.targets_copy() if t.is_qubit_target]
        if op.name == "H":
            hadamard.update(targets)
        elif op.name == "MR":
            ancillas.update(targets)
        elif op.name == "CX":
            for control, target in zip(targets[::2], targets[1::2]):
                partners.setdefault(control, set()).add(target)
                partners.setdefault(target, set()).add(control)
        if op.name in ("M", "MX", "MR", "MZ"):
            measured.extend(targets)
        if op.name == "OBSERVABLE_INCLUDE":
            for t in op.targets_copy():
                observable.add(measured[t.value])

    def data_index(q):
        x, y = coords[q]
        assert x % 2 == 1 and y % 2 == 1, f"data qubit {q} at {coords[q]}"
        return (y - 1) // 2 * d + (x - 1) // 2

    stabs = {}
    for a in ancillas:
        x, y = coords[a]
        t = TYPE_X if a in hadamard else TYPE_Z
        stabs[(y // 2, x // 2)] = (t, sorted(data_index(q) for q in partners[a]))
    return stabs, sorted(data_index(q) for q in observable), coords


@pytest.mark.parametrize("d", [3, 5, 7])
@pytest.mark.parametrize("basis", ["z", "x"])
def test_supports_types_and_logical_match_stim(d, basis):
    geom = Geometry(d)
    stabs, logical, _ = stim_layout(d, basis)
    print(f"d={d} memory_{basis}: {len(stabs)} stabilizers, logical {logical}")
    ours = {}
    for t in TYPES:
        assert len(geom.stab_pos[t]) == geom.n_stab == (d * d - 1) // 2
        assert geom.stab_pos[t] == sorted(geom.stab_pos[t]), "numbering is not row-major"
        for k, pos in enumerate(geom.stab_pos[t]):
            ours[pos] = (t, geom.support[t][k])
    assert ours == stabs
    expected_type = TYPE_Z if basis == "z" else TYPE_X
    assert geom.logical[expected_type] == logical


@pytest.mark.parametrize("d", [3, 5, 7])
def test_neighbours_follow_stim_coordinates(d):
    geom = Geometry(d)
    stabs, _, coords = stim_layout(d, "z")
    at = {xy: q for q, xy in coords.items()}
    for t in TYPES:
        for k, (pr, pc) in enumerate(geom.stab_pos[t]):
            x, y = 2 * pc, 2 * pr
            for direction, (dx, dy) in STIM_STEP.items():
                data_xy = (x + dx // 2, y + dy // 2)
                q = geom.data[t][k][direction]
                if data_xy not in at:
                    assert q == NONE and geom.nbr[t][k][direction] == NONE
                    continue
                assert q == (data_xy[1] - 1) // 2 * d + (data_xy[0] - 1) // 2
                target = geom.nbr[t][k][direction]
                far = (x + dx, y + dy)
                far_pos = (far[1] // 2, far[0] // 2)
                if far_pos in stabs and stabs[far_pos][0] == t:
                    assert target == geom.stab_pos[t].index(far_pos)
                else:
                    assert target == BOUNDARY


@pytest.mark.parametrize("d", [3, 5, 7])
def test_data_membership_edges_and_logicals(d):
    geom = Geometry(d)
    for t in TYPES:
        for q in range(geom.n_data):
            holders = [k for k in range(geom.n_stab) if q in geom.support[t][k]]
            assert len(holders) in (1, 2), (t, q, holders)

            # One owned space edge per data qubit, to the other holder or to B
            owned = [(k, direction) for k in range(geom.n_stab) for direction in range(4)
                     if geom.data[t][k][direction] == q and geom.stab_owns(t, k, direction)]
            assert len(owned) == 1, (t, q, owned)
            k, direction = owned[0]
            target = geom.nbr[t][k][direction]
            assert (target == BOUNDARY) == (len(holders) == 1)
            if target != BOUNDARY:
                assert sorted((k, target)) == holders

        # Logicals commute with the other type and anticommute with each other
        other = 1 - t
        for support in geom.support[other]:
            assert len(set(support) & set(geom.logical[t])) % 2 == 0
    assert len(set(geom.logical[TYPE_X]) & set(geom.logical[TYPE_Z])) % 2 == 1
    assert geom.logical[TYPE_Z] == list(range(d))
    assert geom.logical[TYPE_X] == list(range(0, d * d, d))


def test_small_drawing():
    geom = Geometry(3)
    assert geom.support[TYPE_X] == [[0, 1], [1, 2, 4, 5], [3, 4, 6, 7], [7, 8]]
    assert geom.support[TYPE_Z] == [[0, 1, 3, 4], [2, 5], [3, 6], [4, 5, 7, 8]]
    assert (geom.n_data, geom.n_stab, geom.n_qubits, geom.window_rows) == (9, 4, 17, 6)
    large = Geometry(7)
    assert (large.n_data, large.n_stab, large.n_qubits, large.window_rows) == (49, 24, 97, 14)
    assert geom.qubit_index(None, 5) == 5
    assert geom.qubit_index(TYPE_X, 2) == 11
    assert geom.qubit_index(TYPE_Z, 3) == 16
