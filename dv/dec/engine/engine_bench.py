"""Decode engine bench: build, stimulus and window printout."""

import os
import random
from dataclasses import dataclass, field

from dec_model import BOUNDARY, DIRS, NONE, TYPE_X, TYPE_Z, Geometry, decode_window

RESET_CYCLES = 4
QUIET_CYCLES = 24
UP = 4
DOWN = 5


def build():
    """Distance and stabilizer type of the build, given by the manifest."""
    d = int(os.environ.get("DEC_D", "3"))
    kind = os.environ.get("DEC_TYPE", "x").lower()
    return d, TYPE_Z if kind == "z" else TYPE_X


def type_name(stab_type):
    return "Z" if stab_type == TYPE_Z else "X"


def read_unsigned(handle, what):
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what}: {error}") from error


def qubits(mask):
    return [q for q in range(mask.bit_length()) if mask >> q & 1]


@dataclass
class Row:
    defects: int
    last: bool = False
    gap: int = 0


@dataclass
class Session:
    """One engine session: settings, rows and how it ends.

    stop_after is the index of the row after which the driver offers nothing more and
    i_stop is raised stop_delay cycles after that row's transfer. The session ends with
    the last row's commit, or with the stop, or it is left open for the next start."""

    name: str
    rows: list
    time_boundary: bool = False
    decode_limit: int = 0
    ready: float = 1.0
    stop_after: int = None
    stop_delay: int = 4
    idle_before: int = 2
    tags: list = field(default_factory=list)


class Stimulus:
    """Defect rows of one type: noise, merges, boundary and chain patterns."""

    def __init__(self, d, stab_type, seed):
        self.geom = Geometry(d)
        self.d = d
        self.t = stab_type
        self.v = self.geom.n_stab
        self.rows = 2 * d
        self.rng = random.Random(seed)

    # Row sets

    def gaps(self, rows, busy=0.5, longest=6):
        for row in rows:
            row.gap = 0 if self.rng.random() < busy else self.rng.randint(1, longest)
        return rows

    def mark_last(self, masks, last=True):
        rows = [Row(mask) for mask in masks]
        if rows and last:
            rows[-1].last = True
        return self.gaps(rows)

    def density(self, n, fraction):
        """Independent detector bits, each set with the given probability."""
        return [
            sum(1 << k for k in range(self.v) if self.rng.random() < fraction) for _ in range(n)
        ]

    def noise(self, n, p, first_reference=False):
        """Detector rows of phenomenological noise at error rate p.

        A data error between rounds flips the detectors of every stabilizer of the type
        that holds the qubit, and a measurement error flips one detector in two
        consecutive rows. With first_reference, round 0's measurement error flips the
        first row alone, as on a type whose first row has an edge to the boundary."""
        geom = self.geom
        rows = [0] * n
        for r in range(n):
            for q in range(geom.n_data):
                if self.rng.random() < p:
                    for k in range(self.v):
                        if q in geom.support[self.t][k]:
                            rows[r] ^= 1 << k
            for k in range(self.v):
                if self.rng.random() < p:
                    rows[r] ^= 1 << k
                    if r + 1 < n:
                        rows[r + 1] ^= 1 << k
        if first_reference:
            for k in range(self.v):
                if self.rng.random() < p:
                    rows[0] ^= 1 << k
        return rows

    # Vertex walks

    def step(self, vertex, direction, n_rows):
        """The vertex one edge away, BOUNDARY, or None where no edge exists."""
        r, k = vertex
        if direction == UP:
            return (r - 1, k) if r > 0 else None
        if direction == DOWN:
            return (r + 1, k) if r + 1 < n_rows else None
        far = self.geom.nbr[self.t][k][direction]
        if far == NONE:
            return None
        if far == BOUNDARY:
            return BOUNDARY
        return (r, far)

    def walk(self, vertex, moves, n_rows):
        """Follow a list of directions; None when one leaves the window or hits B."""
        for direction in moves:
            vertex = self.step(vertex, direction, n_rows)
            if vertex is None or vertex == BOUNDARY:
                return None
        return vertex

    def boundary_distance(self, k):
        """Space edges from stabilizer k to B along the shortest straight walk."""
        best = None
        for direction in range(4):
            vertex = (0, k)
            for count in range(1, self.d + 2):
                vertex = self.step(vertex, direction, 1)
                if vertex is None:
                    break
                if vertex == BOUNDARY:
                    best = count if best is None else min(best, count)
                    break
        return best

    # Patterns

    def pair_cases(self, separations, per_case, n_rows):
        """Two defects joined by a straight walk of s edges, in every direction.

        Each entry gives the direction, separation and positions. Positions are drawn
        so that every row and stabilizer appears, with the pair anywhere in the window."""
        cases = []
        for direction in range(len(DIRS)):
            for s in separations:
                starts = [(r, k) for r in range(n_rows) for k in range(self.v)]
                self.rng.shuffle(starts)
                found = 0
                for start in starts:
                    end = self.walk(start, [direction] * s, n_rows)
                    if end is None:
                        continue
                    cases.append((DIRS[direction], s, start, end))
                    found += 1
                    if found == per_case:
                        break
        return cases

    def bent_cases(self, count, n_rows):
        """Defects joined by a walk that turns, mixing space and time moves."""
        cases = []
        tries = 0
        while len(cases) < count and tries < 100 * count:
            tries += 1
            moves = [self.rng.randrange(len(DIRS)) for _ in range(self.rng.randint(2, 4))]
            start = (self.rng.randrange(n_rows), self.rng.randrange(self.v))
            end = self.walk(start, moves, n_rows)
            if end is None or end == start:
                continue
            cases.append(("+".join(DIRS[m] for m in moves), len(moves), start, end))
        return cases

    def window(self, n_rows, vertices):
        masks = [0] * n_rows
        for r, k in vertices:
            masks[r] ^= 1 << k
        return masks

    def space_boundary_rows(self, n_rows):
        """One defect per case at each distance from the space boundary."""
        by_distance = {}
        for k in range(self.v):
            by_distance.setdefault(self.boundary_distance(k), []).append(k)
        cases = []
        for distance in sorted(by_distance):
            for k in by_distance[distance]:
                r = self.rng.randrange(n_rows)
                cases.append((distance, self.window(n_rows, [(r, k)])))
        return cases

    def chain_rows(self, n_rows, length, direction):
        """The two ends of the longest straight error chain up to length edges."""
        starts = [(r, k) for r in range(n_rows) for k in range(self.v)]
        self.rng.shuffle(starts)
        for size in range(length, 0, -1):
            for start in starts:
                end = self.walk(start, [direction] * size, n_rows)
                if end is not None:
                    return size, self.window(n_rows, [start, end])
        return None


# Window printout for a commit that differs


def window_inputs(d, stab_type, rows, toggles, first_boundary, last_boundary, commit_rows):
    """The arguments of decode_window for one decode, toggles applied to row 0."""
    defects = list(rows)
    if defects:
        defects[0] ^= toggles
    return (Geometry(d), stab_type, defects, first_boundary, last_boundary, commit_rows)


def describe_window(case):
    geom, stab_type, defects, first_boundary, last_boundary, commit_rows = case
    result = decode_window(geom, stab_type, defects, first_boundary, last_boundary, commit_rows)
    lines = [
        f"    window of {len(defects)} rows, commit {commit_rows}, boundary up {first_boundary} "
        f"down {last_boundary}, {result.growth_steps} growth steps",
        f"    model flips {qubits(result.flips)}, toggles {result.toggles:#x}",
        "    row: defects | per stabilizer label/dist/parent/sp",
    ]
    for r, mask in enumerate(defects):
        cells = []
        for k in range(geom.n_stab):
            parent = result.parent.get((r, k))
            name = "-" if parent is None else DIRS[parent]
            cells.append(
                f"{k}:{result.label[(r, k)]}/{result.dist[(r, k)]}/{name}/{result.sp[(r, k)]}"
            )
        lines.append(f"    {r:3d}: {mask:#0{geom.n_stab // 4 + 3}x} | " + " ".join(cells))
    lines.append(f"    correction edges {result.edges}")
    return "\n".join(lines)
