"""Bench clock of the decoder environments."""

from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time, get_time_from_sim_steps

from bench_clock import EdgeClock


class BenchClock(EdgeClock):
    """EdgeClock toggled by the simulator interface instead of a Python task,
    with waits that sleep on a timer up to half a cycle before the edge they
    wait for. A task woken on every edge costs more than the design's own cycle
    in the simulator.

    A task that polls testbench state reads it half a cycle before the poll
    edge, where it sees what a task woken first at that edge sees, before the
    monitors of that edge have published."""

    def __init__(self, dut, period_ns):
        super().__init__(dut, period_ns)
        self.signal = dut.i_clk
        self.rising = RisingEdge(dut.i_clk)
        self.half_ps = self.period_ps // 2
        step_ps = get_time_from_sim_steps(1, "ps")
        if step_ps < 1 or step_ps != int(step_ps):
            raise ValueError(f"simulator step of {step_ps} ps, the bench clock needs whole picoseconds")
        self.step_ps = int(step_ps)

    def start(self):
        self.start_ps = self.now()
        Clock(self.signal, self.period_ns, unit="ns", impl="gpi").start(start_high=False)

    def now(self):
        # Simulator steps scaled to picoseconds, cheaper than a conversion of units
        return get_sim_time() * self.step_ps

    def edge(self):
        elapsed = self.now() - self.start_ps - self.half_ps
        return 0 if elapsed < 0 else elapsed // self.period_ps + 1

    def passed(self):
        """Rising edges that have happened. Right at an edge's time, before the
        clock has risen, that edge is not counted."""
        edge = self.edge()
        at_edge = (self.now() - self.start_ps - self.half_ps) % self.period_ps == 0
        if edge and at_edge and self.signal.value != 1:
            edge -= 1
        return edge

    def timer_before(self, edge):
        """Timer to half a cycle before rising edge `edge`, or None once that has passed."""
        delay = self.start_ps + (edge - 1) * self.period_ps - self.now()
        return Timer(delay, unit="ps") if delay > 0 else None

    async def before(self, edge):
        """Sleep until half a cycle before rising edge `edge`, if that is still ahead."""
        timer = self.timer_before(edge)
        if timer is not None:
            await timer

    async def past(self, edge):
        """Sleep until one time step past rising edge `edge`, if that is still
        ahead. A task that only hands work to others needs no edge trigger."""
        delay = self.start_ps + self.half_ps + (edge - 1) * self.period_ps + self.step_ps - self.now()
        if delay > 0:
            await Timer(delay, unit="ps")

    async def to_edge(self, edge):
        """Wait for rising edge `edge`, at once if it has passed."""
        await self.before(edge)
        while self.edge() < edge:
            await self.rising

    async def cycles(self, count):
        """Wait for `count` rising edges, as ClockCycles does."""
        if count <= 2:
            for _ in range(count):
                await self.rising
            return
        await self.to_edge(self.passed() + count)

    async def sample_at(self, edge, probe):
        """Wait for rising edge `edge` and return what `probe()` gave just before it."""
        if edge <= self.passed():
            return probe()
        await self.before(edge)
        value = probe()
        while self.edge() < edge:
            await self.rising
        return value

    async def poll(self, every, probe, accept=bool, limit=None):
        """Wait as a loop of `every` cycles that ends once `accept(probe())`, the
        probe read just before each poll edge. Returns at that edge with the
        probe's value, or with the last value after `limit` polls."""
        edge = self.passed()
        count = 0
        while True:
            edge += every
            count += 1
            await self.before(edge)
            value = probe()
            if accept(value) or (limit is not None and count >= limit):
                while self.edge() < edge:
                    await self.rising
                return value
