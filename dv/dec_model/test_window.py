"""Window corrections clear their defects."""

import random
import time

import pytest

from .geometry import TYPES, Geometry
from .window import SPACE, TIME, TIME_BOUNDARY, decode_window


def correction_syndrome(geom, t, n, edges):
    """Defects that the correction edges explain, B absorbing."""
    rows = [0] * n
    for kind, row, index in edges:
        if kind == SPACE:
            for k, support in enumerate(geom.support[t]):
                if index in support:
                    rows[row] ^= 1 << k
        elif kind == TIME:
            rows[row] ^= 1 << index
            rows[row + 1] ^= 1 << index
        else:
            rows[row] ^= 1 << index
    return rows


def check(geom, t, defects, first, last, commit):
    result = decode_window(geom, t, defects, first, last, commit)
    assert correction_syndrome(geom, t, len(defects), result.edges) == list(defects)

    # Time boundary edges only where asked for
    for kind, row, _ in result.edges:
        if kind == TIME_BOUNDARY:
            assert (row == 0 and first) or (row == len(defects) - 1 and last)

    # Flips and toggles are the committed part of the correction
    flips = toggles = 0
    for kind, row, index in result.edges:
        if kind == SPACE and row < commit:
            flips ^= 1 << index
        if kind == TIME and row == commit - 1:
            toggles ^= 1 << index
    assert (result.flips, result.toggles) == (flips, toggles)

    # Tree: every parent one step nearer its root, in the same cluster
    for (row, k), direction in result.parent.items():
        dist = result.dist[(row, k)]
        if direction is None:
            assert dist == 0
            continue
        if direction < 4:
            target = geom.nbr[t][k][direction]
            far = None if target < 0 else (row, target)
        else:
            far = (row - 1 if direction == 4 else row + 1, k)
            far = far if 0 <= far[0] < len(defects) else None
        if far is None:
            assert (result.label[(row, k)], dist) == (0, 1)
        else:
            assert result.label[far] == result.label[(row, k)]
            assert result.dist[far] == dist - 1
    return result


def hard_patterns(geom, n):
    stabs = geom.n_stab
    full = (1 << stabs) - 1
    yield "single at every vertex", [[1 << k if r == row else 0 for r in range(n)]
                                     for row in range(n) for k in range(stabs)]
    yield "all-defect rows", [[full if r == row else 0 for r in range(n)] for row in range(n)]
    yield "all-defect window", [[full] * n]
    yield "time chains", [[1 << k if r in (0, n - 1) else 0 for r in range(n)]
                          for k in range(stabs)]
    yield "commit boundary", [[(1 << k) if r in (geom.d - 1, geom.d) else 0 for r in range(n)]
                              for k in range(stabs)]
    yield "first and last corners", [[1 | 1 << (stabs - 1) if r in (0, n - 1) else 0
                                       for r in range(n)]]
    yield "alternate rows", [[full if r % 2 == phase else 0 for r in range(n)]
                             for phase in (0, 1)]
    yield "checkerboard", [[sum(1 << k for k in range(stabs) if (k + r) % 2 == phase)
                            for r in range(n)] for phase in (0, 1)]
    yield "pairs far apart", [[1 if r == 0 else (1 << (stabs - 1) if r == n - 1 else 0)
                               for r in range(n)]]


@pytest.mark.parametrize("d", [3, 5, 7])
def test_hard_patterns(d):
    geom = Geometry(d)
    count = 0
    for t in TYPES:
        for n in sorted({1, 2, d, d + 1, 2 * d - 1, 2 * d}):
            for _, windows in hard_patterns(geom, n):
                for defects in windows:
                    for first in (False, True):
                        for last in (False, True):
                            commit = n if last else min(d, n)
                            check(geom, t, defects, first, last, commit)
                            count += 1
    print(f"d={d}: {count} hard windows cleared")


@pytest.mark.parametrize("d", [3, 5, 7])
def test_random_windows(d):
    geom = Geometry(d)
    rng = random.Random(1000 + d)
    steps = []
    for trial in range(600):
        t = trial % 2
        n = rng.randint(1, 2 * d)
        p = rng.choice([0.005, 0.02, 0.05, 0.15, 0.4])
        defects = [sum((rng.random() < p) << k for k in range(geom.n_stab)) for _ in range(n)]

        # Merging clusters: a few adjacent pairs in space and time
        for _ in range(rng.randint(0, 3)):
            r, k = rng.randrange(n), rng.randrange(geom.n_stab)
            defects[r] ^= 1 << k
            if r + 1 < n and rng.random() < 0.5:
                defects[r + 1] ^= 1 << k
            else:
                target = geom.nbr[t][k][rng.randrange(4)]
                if target >= 0:
                    defects[r] ^= 1 << target
        first, last = rng.random() < 0.5, rng.random() < 0.5
        commit = rng.randint(1, n)
        steps.append(check(geom, t, defects, first, last, commit).growth_steps)
    print(f"d={d}: 600 random windows cleared, at most {max(steps)} growth steps")


def test_d7_window_time():
    geom = Geometry(7)
    rng = random.Random(7)
    windows = []
    for _ in range(200):
        # About 1% noise: two data or measurement faults per vertex-row on average
        defects = [0] * 14
        for r in range(14):
            for k in range(geom.n_stab):
                if rng.random() < 0.04:
                    defects[r] ^= 1 << k
        windows.append(defects)
    began = time.perf_counter()
    for index, defects in enumerate(windows):
        decode_window(geom, index % 2, defects, False, False, 7)
    mean = (time.perf_counter() - began) / len(windows)
    print(f"D=7 window at about 1%: {mean * 1e3:.2f} ms on average")
    assert mean < 0.010
