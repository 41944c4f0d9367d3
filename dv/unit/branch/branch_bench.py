"""Branch unit testbench harness."""

import os
from collections import Counter, defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, select

from branch_ref import (
    MAX_DRIVE,
    TABLE_ENTRIES,
    TAG_MASK,
    BranchReference,
    Signature,
)

RESET_CYCLES = 4
RESULT_W = 144
WAIT_W = 72
ENTRY_W = 145
OUTCOME_W = 3
START_W = 8


def build():
    """Tone and channel counts of the build, given by the manifest."""
    return int(os.environ.get("BRANCH_TONES", "16")), int(os.environ.get("BRANCH_DRIVE", "16"))


def pack_result(record):
    return (
        (1 << 143)
        | ((record.word & TAG_MASK) << 119)
        | ((record.offset & 7) << 116)
        | ((record.seq & 0xFFFF) << 100)
        | (int(record.truncated) << 99)
        | (int(record.aborted) << 98)
        | (int(record.state) << 97)
        | (int(record.leak) << 96)
        | ((record.i & ((1 << 48) - 1)) << 48)
        | (record.q & ((1 << 48) - 1))
    )


def pack_wait(wait):
    return (
        (1 << 71)
        | ((wait.word & TAG_MASK) << 47)
        | ((wait.offset & 7) << 44)
        | ((wait.mask & 0xFFFF) << 28)
        | ((wait.first & 0x3F) << 22)
        | ((wait.last & 0x3F) << 16)
        | (wait.timeout & 0xFFFF)
    )


def pack_entry(item):
    waves = 0
    for channel in range(MAX_DRIVE):
        waves |= (item.act_wave[channel] & 0xF) << (4 * channel)
    return (
        (int(item.enable) << 144)
        | ((item.mask & 0xFFFFFFFF) << 112)
        | ((item.value & 0xFFFFFFFF) << 80)
        | ((item.act_enable & 0xFFFF) << 64)
        | waves
    )


def pack_table(table):
    value = 0
    for index in range(TABLE_ENTRIES):
        value |= pack_entry(table[index]) << (ENTRY_W * index)
    return value


def read_unsigned(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


class BranchBench:
    """Drives etq_branch as the timebase, readout and sequencer do, and records its outputs."""

    def __init__(self, dut):
        self.dut = dut
        self.n_tones, self.n_drive = build()
        self.observed = {}
        dut.i_rst_n.value = 0
        self._idle_inputs()
        dut.i_table.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))

    def _idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_start.value = 0
        dut.i_stop.value = 0
        dut.i_result.value = 0
        dut.i_wait_cmd.value = 0

    async def reset(self):
        dut = self.dut
        for cycle in range(RESET_CYCLES):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if cycle:
                signature = self._sample(-1)
                assert signature.empty(), f"outputs during reset: {signature.describe()}"
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def _sample(self, cycle):
        dut = self.dut
        outcome = read_unsigned(dut.o_outcome, "o_outcome", cycle)
        start = read_unsigned(dut.o_fb_start, "o_fb_start", cycle)
        timeout = read_unsigned(dut.o_timeout, "o_timeout", cycle)
        collision = read_unsigned(dut.o_collision, "o_collision", cycle)
        outcomes = {}
        starts = {}
        for channel in range(self.n_drive):
            field = outcome >> (OUTCOME_W * channel) & 0x7
            if field & 0x4:
                outcomes[channel] = (bool(field & 0x2), bool(field & 0x1))
            field = start >> (START_W * channel) & 0xFF
            if field & 0x80:
                offset = field >> 4 & 0x7
                wave = field & 0xF
                starts[channel] = wave if offset == 0 else f"wave {wave} at offset {offset}"
        return Signature(
            tuple(sorted(outcomes.items())),
            tuple(sorted(starts.items())),
            tuple(c for c in range(self.n_drive) if timeout >> c & 1),
            tuple(c for c in range(self.n_drive) if collision >> c & 1),
        )

    def _inputs(self, plan, cycle, previous_table):
        dut = self.dut
        # Drive the timebase
        word, running, start, stop, _ = plan.cycles[cycle]
        dut.i_word.value = word
        dut.i_running.value = int(running)
        dut.i_start.value = int(start)
        dut.i_stop.value = int(stop)

        # Pack the results that arrive in this cycle
        results = 0
        if plan.junk:
            for slot in range(self.n_tones):
                junk = plan.rng.getrandbits(RESULT_W - 1)
                results |= junk << (RESULT_W * slot)
        for record in plan.arrivals.get(cycle, []):
            slot = record.tone
            results &= ~(((1 << RESULT_W) - 1) << (RESULT_W * slot))
            results |= pack_result(record) << (RESULT_W * slot)
        dut.i_result.value = results

        # Pack the wait commands
        waits = 0
        if plan.junk:
            for channel in range(self.n_drive):
                waits |= plan.rng.getrandbits(WAIT_W - 1) << (WAIT_W * channel)
        for _, wait in plan.waits.get(cycle, []):
            waits &= ~(((1 << WAIT_W) - 1) << (WAIT_W * wait.channel))
            waits |= pack_wait(wait) << (WAIT_W * wait.channel)
        dut.i_wait_cmd.value = waits

        # Write the live table only when it changes
        table = plan.table_at(cycle)
        if table is not previous_table:
            dut.i_table.value = pack_table(table)
        return table

    async def execute(self, plan):
        """Drive every cycle of the plan and record the non-empty output cycles."""
        dut = self.dut
        self.observed = {}
        table = None
        for cycle in range(len(plan.cycles)):
            await RisingEdge(dut.i_clk)
            table = self._inputs(plan, cycle, table)
            await ReadOnly()
            signature = self._sample(cycle)
            if not signature.empty():
                self.observed[cycle] = signature
        await RisingEdge(dut.i_clk)
        self._idle_inputs()
        print(f"{plan.name}: drove {len(plan.cycles)} cycles, {len(plan.runs)} runs")

    def check(self, plan, reference):
        """Compare the recorded outputs with the reference and print figures."""
        # Match every cycle with outputs, seen or expected
        allowed, arms_by_cycle = reference.allowed()
        problems = []
        for cycle in sorted(set(allowed) | set(self.observed)):
            seen = self.observed.get(cycle, Signature())
            options = allowed.get(cycle, {Signature()})
            if seen in options:
                continue
            word, running, _, _, run = plan.cycles[cycle]
            where = f"cycle {cycle} (run {run}, word {word}, {'running' if running else 'not running'})"
            expected = " | ".join(sorted(o.describe() for o in options))
            problems.append(f"{where}: expected {expected}; seen {seen.describe()}")
            for arm in arms_by_cycle.get(cycle, []):
                problems.append(f"    {arm.describe()}")

        self._figures(plan, reference)
        for line in problems[:40]:
            print(f"{plan.name}: MISMATCH {line}")
        assert not problems, f"{plan.name}: {len(problems)} mismatch lines against the reference"

    def _figures(self, plan, reference):
        kinds = Counter()
        for arm in reference.arms:
            if arm.kind == "decided":
                taken = {index is not None for index, _ in arm.candidates}
                kinds["taken" if taken == {True} else "not taken" if taken == {False} else "either"] += 1
            else:
                kinds[arm.kind] += 1
        starts = sum(len(s.starts) for s in self.observed.values())
        collisions = sum(len(s.collisions) for s in self.observed.values())
        summary = ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items()))
        print(
            f"{plan.name}: {len(reference.arms)} arms ({summary}); seen {starts} feedback starts, "
            f"{collisions} collisions"
        )
        latencies = self.handoff_latencies(plan, reference)
        if latencies:
            spread = sorted(Counter(latencies).items())
            print(f"{plan.name}: hand-off cycle minus satisfying close word, seen {spread}")

    def outcomes_per_arm(self, reference):
        """Seen outcomes on each arm's channel from its arrival to the next wait on that channel."""
        seen = defaultdict(list)
        for cycle, signature in self.observed.items():
            for channel, _ in signature.outcomes:
                seen[channel].append(cycle)
        arms = defaultdict(list)
        for arm in reference.arms:
            arms[arm.wait.channel].append(arm)
        counts = []
        for channel, channel_arms in arms.items():
            channel_arms.sort(key=lambda a: a.arrival)
            ends = [a.arrival for a in channel_arms[1:]] + [None]
            for arm, end in zip(channel_arms, ends):
                hits = [c for c in seen[channel] if c > arm.arrival and (end is None or c <= end)]
                counts.append((arm, len(hits)))
        return counts

    def handoff_latencies(self, plan, reference):
        """Seen distance from the satisfying close word to the outcome, per decided arm."""
        outcome_cycles = defaultdict(list)
        for cycle, signature in self.observed.items():
            for channel, _ in signature.outcomes:
                outcome_cycles[channel].append(cycle)
        latencies = []
        for arm in reference.arms:
            if arm.kind != "decided" or arm.outcome_cycle is None:
                continue
            after = [c for c in outcome_cycles[arm.wait.channel] if c > arm.arrival]
            if after:
                latencies.append(min(after) - arm.run.cycle(arm.satisfied))
        return latencies


async def watchdog(clock, limit, name):
    """Fail the test when it runs past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def guarded(dut, body, limit, name):
    """Run a test body under a cycle watchdog."""
    await select(body, watchdog(dut.i_clk, limit, name))


async def run_plan(dut, plan, intent=None):
    """Check the test's intent on the reference, then reset, drive and compare."""
    plan.finish()
    reference = BranchReference(plan)
    if intent is not None:
        intent(reference)
    bench = BranchBench(dut)

    async def body():
        await bench.reset()
        await bench.execute(plan)
        bench.check(plan, reference)

    await guarded(dut, body(), len(plan.cycles) + 100, plan.name)
    return bench, reference


def expect_arm(reference, wait, kind, entry=None, word=None):
    """Assert that the reference gives an arm the outcome that a test intends."""
    arms = [a for a in reference.arms if a.wait is wait]
    assert len(arms) == 1
    arm = arms[0]
    if kind in ("taken", "not taken"):
        assert arm.kind == "decided", f"test intent: {arm.describe()} is not decided"
        winners = {index for index, _ in arm.candidates}
        want = {entry} if kind == "taken" else {None}
        assert winners == want, f"test intent: {arm.describe()} should be {kind} {entry}"
    else:
        assert arm.kind == kind, f"test intent: {arm.describe()} should be {kind}"
    if word is not None:
        assert arm.satisfied == word, f"test intent: {arm.describe()} should be satisfied at {word}"
    return arm

