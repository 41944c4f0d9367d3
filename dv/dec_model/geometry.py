"""Rotated surface-code geometry."""

TYPE_X = 0
TYPE_Z = 1
TYPES = (TYPE_X, TYPE_Z)
BOUNDARY = -2
NONE = -1
DIRS = ("NW", "NE", "SW", "SE", "UP", "DOWN")
DIR_NW, DIR_NE, DIR_SW, DIR_SE, DIR_UP, DIR_DOWN = range(6)
SPACE_DIRS = (DIR_NW, DIR_NE, DIR_SW, DIR_SE)

# Row and column steps of the space directions
_STEP = {DIR_NW: (-1, -1), DIR_NE: (-1, 1), DIR_SW: (1, -1), DIR_SE: (1, 1)}


def parity(value):
    return bin(value).count("1") & 1


def mask_of(qubits):
    value = 0
    for q in qubits:
        value |= 1 << q
    return value


class Geometry:
    def __init__(self, d):
        if d < 3 or d % 2 == 0:
            raise ValueError(f"distance {d} is not an odd number of at least 3")
        self.d = d
        self.n_data = d * d
        self.n_stab = (d * d - 1) // 2
        self.n_qubits = 2 * d * d - 1
        self.window_rows = 2 * d

        # Plaquettes of each type in row-major order
        self.stab_pos = [[], []]
        for pr in range(d + 1):
            for pc in range(d + 1):
                t = self.plaquette_type(pr, pc)
                if t is not None:
                    self.stab_pos[t].append((pr, pc))
        index = [{pos: k for k, pos in enumerate(self.stab_pos[t])} for t in TYPES]

        # Data qubit and neighbour of each space direction
        self.data = [[], []]
        self.nbr = [[], []]
        for t in TYPES:
            for pr, pc in self.stab_pos[t]:
                data_row, nbr_row = [], []
                for dr, dc in (_STEP[direction] for direction in SPACE_DIRS):
                    row = pr + (dr - 1) // 2
                    col = pc + (dc - 1) // 2
                    if 0 <= row < d and 0 <= col < d:
                        data_row.append(row * d + col)
                        nbr_row.append(index[t].get((pr + dr, pc + dc), BOUNDARY))
                    else:
                        data_row.append(NONE)
                        nbr_row.append(NONE)
                self.data[t].append(data_row)
                self.nbr[t].append(nbr_row)
        self.support = [[sorted(q for q in row if q != NONE) for row in self.data[t]] for t in TYPES]
        self.support_mask = [[mask_of(s) for s in self.support[t]] for t in TYPES]

        # Logical supports
        self.logical = [[q for q in range(self.n_data) if q % d == 0], list(range(d))]
        self.logical_mask = [mask_of(self.logical[t]) for t in TYPES]

    def plaquette_type(self, pr, pc):
        """Type of the plaquette at (pr, pc), or None where there is none."""
        d = self.d
        if not (0 <= pr <= d and 0 <= pc <= d):
            return None
        if pr % 2 == pc % 2:
            return TYPE_Z if 1 <= pr <= d - 1 else None
        return TYPE_X if 1 <= pc <= d - 1 else None

    def qubit_index(self, t, index):
        if t is None:
            return index
        return self.n_data + t * self.n_stab + index

    def qubit_of_index(self, index):
        """(type or None, index within it) of a map index."""
        if index < self.n_data:
            return None, index
        t, k = divmod(index - self.n_data, self.n_stab)
        return t, k

    def stab_owns(self, t, k, direction):
        target = self.nbr[t][k][direction]
        return target == BOUNDARY or (target >= 0 and direction in (DIR_SW, DIR_SE))

    def syndrome(self, t, errors):
        """Bit k: parity of the data mask errors over stabilizer k of type t."""
        value = 0
        for k, support in enumerate(self.support_mask[t]):
            value |= parity(errors & support) << k
        return value
