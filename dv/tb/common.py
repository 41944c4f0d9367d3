"""Sampling helpers, cycle numbering and the cycle watchdog."""

import cocotb
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotb.types._resolve import RESOLVE_X
from cocotb.utils import get_sim_time

# Weak levels read as strong ones, as in cocotb's own conversion
_WEAK_LEVELS = str.maketrans({"L": "0", "H": "1"})


class WatchdogExpired(Exception):
    pass


def value_of(handle):
    """Integer value of a port, or None while any bit is X or Z."""
    # Parse the simulator's bit string here, because a LogicArray built for
    # every read of every port in every cycle costs more than the sampling itself.
    # A stand-in for a tied port has no simulator handle and gives its value.
    raw = getattr(handle, "_handle", None)
    if raw is None:
        return int(handle.value)
    text = raw.get_signal_val_binstr().translate(_WEAK_LEVELS)
    if "-" in text:
        return None
    try:
        return int(text, 2)
    except ValueError:
        return None


if RESOLVE_X is not None:
    # Keep cocotb's conversion where COCOTB_RESOLVE_X gives X and Z a value
    def value_of(handle):
        """Integer value of a port, or None while any bit is X or Z."""
        try:
            return int(handle.value)
        except ValueError:
            return None


class CycleClock:
    """Numbers the rising edges of one clock.

    Cycle k is the clock period that ends with rising edge k. The environment
    calls tick() once after every edge, before any monitor samples."""

    def __init__(self, clock, period_ns):
        self.clock = clock
        self.period_ns = period_ns
        self.cycle = 0
        self.edge_cycle = {}
        self._reference = None

    def tick(self):
        self.cycle += 1
        self.edge_cycle[get_sim_time()] = self.cycle
        if self._reference is None:
            self._reference = (get_sim_time(unit="ps"), self.cycle)
        return self.cycle

    def edge(self):
        """Number of the latest rising edge, from the simulation time. Right after
        an edge it is that edge's cycle, whether or not tick() has run yet."""
        time, cycle = self._reference
        return cycle + round(get_sim_time(unit="ps") - time) // (self.period_ns * 1000)

    async def to_edge(self, cycle):
        """Wait for rising edge `cycle`, so that what is driven next lands in cycle + 1."""
        while self.edge() < cycle:
            await RisingEdge(self.clock)
        if self.edge() != cycle:
            raise RuntimeError(f"edge {cycle} has passed, now at edge {self.edge()}")


async def with_watchdog(clock, body, max_cycles):
    """Run a coroutine and fail with WatchdogExpired if it outlasts `max_cycles` edges."""
    task = cocotb.start_soon(body)
    expiry = ClockCycles(clock, max_cycles)
    done = await First(task, expiry)
    if done is expiry:
        task.cancel()
        raise WatchdogExpired(f"cycle watchdog: test did not finish within {max_cycles} cycles")
    return task.result()
