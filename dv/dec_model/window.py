"""Window decode by fixed points."""

from dataclasses import dataclass, field
from functools import lru_cache

from .geometry import BOUNDARY, DIR_DOWN, DIR_UP, NONE, SPACE_DIRS

SPACE, TIME, TIME_BOUNDARY = range(3)
FULL = 2


@dataclass
class WindowResult:
    flips: int
    toggles: int
    label: dict
    dist: dict
    parent: dict
    sp: dict
    growth_steps: int
    edges: list = field(default_factory=list)


class WindowGraph:
    """Decoding graph of one type over n window rows, vertex r*V + k, B last."""

    def __init__(self, geom, t, n, first_boundary, last_boundary):
        stabs = geom.n_stab
        self.n_rows = n
        self.n_stab = stabs
        self.boundary = n * stabs
        self.adj = [[None] * 6 for _ in range(n * stabs)]
        self.incident = [[] for _ in range(n * stabs + 1)]
        self.ends = []
        self.info = []
        keys = {}

        def edge(key, u, w, info):
            if key not in keys:
                keys[key] = len(self.ends)
                self.ends.append((u, w))
                self.info.append(info)
                self.incident[u].append(keys[key])
                self.incident[w].append(keys[key])
            return keys[key]

        for r in range(n):
            for k in range(stabs):
                v = r * stabs + k
                for direction in SPACE_DIRS:
                    target = geom.nbr[t][k][direction]
                    if target == NONE:
                        continue
                    q = geom.data[t][k][direction]
                    far = self.boundary if target == BOUNDARY else r * stabs + target
                    self.adj[v][direction] = (edge(("s", r, q), v, far, (SPACE, r, q)), far)
                if r > 0:
                    far = v - stabs
                    self.adj[v][DIR_UP] = (edge(("t", r - 1, k), far, v, (TIME, r - 1, k)), far)
                elif first_boundary:
                    far = self.boundary
                    self.adj[v][DIR_UP] = (edge(("u", k), v, far, (TIME_BOUNDARY, r, k)), far)
                if r < n - 1:
                    far = v + stabs
                    self.adj[v][DIR_DOWN] = (edge(("t", r, k), v, far, (TIME, r, k)), far)
                elif last_boundary:
                    far = self.boundary
                    self.adj[v][DIR_DOWN] = (edge(("d", k), v, far, (TIME_BOUNDARY, r, k)), far)


@lru_cache(maxsize=256)
def _graph(geom, t, n, first_boundary, last_boundary):
    return WindowGraph(geom, t, n, first_boundary, last_boundary)


def decode_window(geom, t, defects, first_boundary, last_boundary, commit_rows):
    n = len(defects)
    if not 1 <= n <= geom.window_rows or not 1 <= commit_rows <= n:
        raise ValueError(f"window of {n} rows committing {commit_rows}")
    graph = _graph(geom, t, n, bool(first_boundary), bool(last_boundary))
    stabs = geom.n_stab
    boundary = graph.boundary
    defect = [(defects[v // stabs] >> (v % stabs)) & 1 for v in range(boundary)] + [0]

    # Clusters as a union-find with parity, boundary and member lists
    root_of = list(range(boundary + 1))
    odd_parity = defect[:]
    holds_b = [False] * boundary + [True]
    members = [[v] for v in range(boundary + 1)]

    def find(v):
        while root_of[v] != v:
            root_of[v] = root_of[root_of[v]]
            v = root_of[v]
        return v

    growth = [0] * len(graph.ends)
    odd_roots = {v for v in range(boundary) if defect[v]}
    steps = 0
    while odd_roots:
        steps += 1

        # Grow every edge by the odd bits of its ends
        grown = []
        for root in odd_roots:
            for v in members[root]:
                for e in graph.incident[v]:
                    if growth[e] < FULL:
                        growth[e] += 1
                        if growth[e] == FULL:
                            grown.append(e)

        # Merge the clusters that full edges join
        for e in grown:
            a, b = (find(v) for v in graph.ends[e])
            if a == b:
                continue
            if len(members[a]) < len(members[b]):
                a, b = b, a
            root_of[b] = a
            members[a].extend(members[b])
            members[b] = []
            odd_parity[a] ^= odd_parity[b]
            holds_b[a] = holds_b[a] or holds_b[b]
        odd_roots = {r for r in (find(v) for v in odd_roots) if odd_parity[r] and not holds_b[r]}

    # Flood fixed point: least id as label, breadth-first distance from it
    label = [v + 1 for v in range(boundary)] + [0]
    dist = [0] * (boundary + 1)
    for root in range(boundary + 1):
        if root_of[root] != root or len(members[root]) == 1:
            continue
        start = boundary if holds_b[root] else min(members[root])
        tag = 0 if holds_b[root] else start + 1
        seen = {start}
        frontier = [start]
        depth = 0
        while frontier:
            depth += 1
            following = []
            for x in frontier:
                for e in graph.incident[x]:
                    if growth[e] < FULL:
                        continue
                    u, w = graph.ends[e]
                    y = w if u == x else u
                    if y not in seen:
                        seen.add(y)
                        label[y] = tag
                        dist[y] = depth
                        following.append(y)
            frontier = following

    # Tree: first full direction towards dist - 1
    parent = [None] * boundary
    order = []
    for v in range(boundary):
        if dist[v] == 0:
            continue
        order.append(v)
        for direction, link in enumerate(graph.adj[v]):
            if link is not None and growth[link[0]] == FULL and dist[link[1]] == dist[v] - 1:
                parent[v] = direction
                break

    # Subtree parity, deepest first, then peel
    sp = defect[:boundary]
    order.sort(key=lambda v: -dist[v])
    flips = 0
    toggles = 0
    edges = []
    for v in order:
        e, far = graph.adj[v][parent[v]]
        if far != boundary:
            sp[far] ^= sp[v]
        if not sp[v]:
            continue
        kind, row, index = graph.info[e]
        edges.append(graph.info[e])
        if kind == SPACE and row < commit_rows:
            flips ^= 1 << index
        elif kind == TIME and row == commit_rows - 1:
            toggles ^= 1 << index

    def keyed(values):
        return {(v // stabs, v % stabs): values[v] for v in range(boundary)}

    return WindowResult(flips, toggles, keyed(label), keyed(dist), keyed(parent), keyed(sp),
                        steps, edges)
