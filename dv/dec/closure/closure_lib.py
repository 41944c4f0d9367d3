"""Decode shapes seen by the model, and models with a timing taken from a first run."""

from dataclasses import dataclass, field

from cocotb.triggers import RisingEdge

import dec_model.engine as engine_module
from dec_model import DecoderModel
from dec_model.geometry import TYPES
from dec_model.window import FULL, SPACE, TIME_BOUNDARY, WindowGraph
from dec.tb.env import REG_TAIL
from tb.common import value_of


@dataclass
class Shape:
    """What one window decode of the model went through."""

    t: int
    rows: int
    last: bool
    growth_steps: int
    odd_merges: int = 0
    space_reach: int = 0
    time_reach_first: int = 0
    time_reach_last: int = 0
    peeled: list = field(default_factory=list)


def decode_shape(geom, t, defects, first_boundary, last_boundary, commit_rows, result):
    """Follow the growth of one decode as the model runs it, and count the merges
    of two odd clusters into an even one and the boundary edges that grow full.
    The correction itself is the model's `result`."""
    graph = WindowGraph(geom, t, len(defects), bool(first_boundary), bool(last_boundary))
    stabs = geom.n_stab
    boundary = graph.boundary
    defect = [(defects[v // stabs] >> (v % stabs)) & 1 for v in range(boundary)] + [0]
    root_of = list(range(boundary + 1))
    odd_parity = defect[:]
    holds_b = [False] * boundary + [True]
    members = [[v] for v in range(boundary + 1)]
    shape = Shape(t, len(defects), bool(last_boundary), result.growth_steps)
    shape.peeled = [(kind, row) for kind, row, _ in result.edges]

    def find(v):
        while root_of[v] != v:
            v = root_of[v]
        return v

    # Grow as the fixed points do, one step at a time
    growth = [0] * len(graph.ends)
    odd_roots = {v for v in range(boundary) if defect[v]}
    while odd_roots:
        grown = []
        for root in odd_roots:
            for v in members[root]:
                for e in graph.incident[v]:
                    if growth[e] < FULL:
                        growth[e] += 1
                        if growth[e] == FULL:
                            grown.append(e)
        for e in grown:
            kind, row, _ = graph.info[e]
            if boundary in graph.ends[e]:
                if kind == SPACE:
                    shape.space_reach += 1
                elif kind == TIME_BOUNDARY and row == 0 and first_boundary:
                    shape.time_reach_first += 1
                elif kind == TIME_BOUNDARY:
                    shape.time_reach_last += 1
            a, b = (find(v) for v in graph.ends[e])
            if a == b:
                continue
            if odd_parity[a] and odd_parity[b] and not holds_b[a] and not holds_b[b]:
                shape.odd_merges += 1
            if len(members[a]) < len(members[b]):
                a, b = b, a
            root_of[b] = a
            members[a].extend(members[b])
            members[b] = []
            odd_parity[a] ^= odd_parity[b]
            holds_b[a] = holds_b[a] or holds_b[b]
        odd_roots = {r for r in (find(v) for v in odd_roots) if odd_parity[r] and not holds_b[r]}
    return shape


class ShapeLog:
    """Records the shape of every window decode that the model runs while installed."""

    def __init__(self, geom):
        self.geom = geom
        self.shapes = []
        self.original = None

    def install(self):
        self.original = engine_module.decode_window

        def recorded(geom, t, defects, first_boundary, last_boundary, commit_rows):
            result = self.original(geom, t, defects, first_boundary, last_boundary, commit_rows)
            self.shapes.append(decode_shape(geom, t, list(defects), first_boundary, last_boundary,
                                            commit_rows, result))
            return result

        engine_module.decode_window = recorded
        return self

    def remove(self):
        if self.original is not None:
            engine_module.decode_window = self.original
            self.original = None

    def mark(self):
        return len(self.shapes)

    def since(self, mark):
        return self.shapes[mark:]


def summary(shapes):
    """Totals of a list of shapes, for the test's progress lines."""
    return {
        "decodes": len(shapes),
        "odd_merges": sum(s.odd_merges for s in shapes),
        "space_reach": sum(s.space_reach for s in shapes),
        "time_reach_first": sum(s.time_reach_first for s in shapes),
        "time_reach_last": sum(s.time_reach_last for s in shapes),
        "max_steps": max((s.growth_steps for s in shapes), default=0),
        "peeled_time_boundary": sum(1 for s in shapes for kind, _ in s.peeled if kind == TIME_BOUNDARY),
    }


class LimitModel(DecoderModel):
    """The model with the decodes of the types in `overruns` ending with OVERRUN.

    The specification leaves the length of a decode open, so which decode
    reaches a DECODE_LIMIT above 8 is taken from a first run of the same
    window, and the records, frames and counters are predicted from that."""

    overruns = ()

    def _start(self, cycle):
        super()._start(cycle)
        if self.decode_limit > 8:
            for t in TYPES:
                self.engines[t].overrun_all = t in self.overruns


@dataclass
class SplitWrite:
    """What the pins showed for one write whose halves were offered apart."""

    addr: int
    data: int
    first: str
    aw_taken: int = None
    w_taken: int = None
    accepted: int = None
    answered: int = None
    taken: int = None
    resp: int = None
    expected_resp: int = None
    problems: list = field(default_factory=list)


async def split_write(env, addr, data, first="aw", gap=2, stall=0, limit=200):
    """Offer AW and W of one write `gap` cycles apart, `first` of them first, and
    hold BREADY low for `stall` cycles of the response. Returns a SplitWrite.

    The master cannot separate the channels, so they are driven on the pins
    while it is idle. Its B sink is paused to hold BREADY low, and the
    responses it queues are taken away, since a full queue also holds BREADY low."""
    dut = env.dut
    sink = env.axil.driver.master.write_if.b_channel
    result = SplitWrite(addr, data, first)
    valid = {"aw": dut.i_s_axil_awvalid, "w": dut.i_s_axil_wvalid}
    ready = {"aw": dut.o_s_axil_awready, "w": dut.o_s_axil_wready}
    taken = {"aw": None, "w": None}
    second = "w" if first == "aw" else "aw"
    predictor = env.predictor
    predictor.flush(before=env.cycle)
    expected = []
    model_write = predictor.take_write

    def take_write(cycle, item):
        model_write(cycle, item)
        expected.append(predictor.expected_resps[-1][3])

    predictor.take_write = take_write
    env.reg_busy += 1
    env.reg_wake.set()
    try:
        # Offer the first half
        sink.pause = stall > 0
        await RisingEdge(dut.i_clk)
        dut.i_s_axil_awaddr.value = addr
        dut.i_s_axil_awprot.value = 0
        dut.i_s_axil_wdata.value = data & 0xFFFFFFFF
        dut.i_s_axil_wstrb.value = 0xF
        valid[first].value = 1
        valid[second].value = 0
        offered = None
        waited = 0
        while taken["aw"] is None or taken["w"] is None:
            await RisingEdge(dut.i_clk)
            cycle = env.cycle
            waited += 1
            for half in ("aw", "w"):
                if taken[half] is None and value_of(valid[half]) == 1 and value_of(ready[half]) == 1:
                    taken[half] = cycle
                    valid[half].value = 0
            if value_of(dut.o_s_axil_bvalid) == 1:
                result.problems.append(f"cycle {cycle}: BVALID before both halves were taken")

            # Offer the second half after the gap
            if offered is None and waited >= gap:
                valid[second].value = 1
                offered = cycle
            if waited > limit:
                raise RuntimeError(f"split write {addr:#07x} not accepted within {limit} cycles")
        result.aw_taken, result.w_taken = taken["aw"], taken["w"]
        result.accepted = max(taken.values())

        # Wait for the response and hold it
        held = 0
        while result.taken is None:
            await RisingEdge(dut.i_clk)
            cycle = env.cycle
            bvalid = value_of(dut.o_s_axil_bvalid)
            if result.answered is None and bvalid == 1:
                result.answered = cycle
                result.resp = value_of(dut.o_s_axil_bresp)
            elif result.answered is not None:
                if bvalid != 1:
                    result.problems.append(f"cycle {cycle}: BVALID dropped before BREADY")
                elif value_of(dut.o_s_axil_bresp) != result.resp:
                    result.problems.append(f"cycle {cycle}: BRESP changed while held")
            if result.answered is not None and value_of(dut.i_s_axil_bready) == 1 and bvalid == 1:
                result.taken = cycle
            if result.answered is not None:
                held += 1
                if held >= stall:
                    sink.pause = False
            if cycle > result.accepted + limit:
                raise RuntimeError(f"split write {addr:#07x} not answered within {limit} cycles")
            while not sink.empty():
                sink.recv_nowait()
        await RisingEdge(dut.i_clk)
        if value_of(dut.o_s_axil_bvalid) == 1:
            result.problems.append(f"cycle {env.cycle}: BVALID still high after the response was taken")
        while not sink.empty():
            sink.recv_nowait()

        # Take the model's response to the write
        await RisingEdge(dut.i_clk)
        env.predictor.flush(before=env.cycle)
        if len(expected) != 1:
            result.problems.append(f"the model took {len(expected)} writes, 1 was offered")
        else:
            result.expected_resp = expected[0]
    finally:
        del predictor.take_write
        sink.pause = False
        env.reg_busy -= 1
        env.reg_tail = REG_TAIL
    return result
