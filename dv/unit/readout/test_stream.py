"""Result stream unit tests: one record per tone and cycle in, staging, drops and order."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from readout_bench import guarded

TAG_MASK = (1 << 24) - 1
RESULT_W = 144
RECORD_W = 128
KEEP_W = 16
STAGING = 16


def tone_count():
    return int(os.environ.get("STREAM_TONES", "4"))


def pack_result(seq, flags, i_sum, q_sum, offset=0, word=0):
    truncated, aborted, state, leak = flags
    return (
        (1 << 143)
        | ((word & TAG_MASK) << 119)
        | ((offset & 7) << 116)
        | ((seq & 0xFFFF) << 100)
        | (truncated << 99)
        | (aborted << 98)
        | (state << 97)
        | (leak << 96)
        | ((i_sum & ((1 << 48) - 1)) << 48)
        | (q_sum & ((1 << 48) - 1))
    )


def expected_record(tone, seq, flags, i_sum, q_sum):
    """Record slot as the specification lays it out."""
    truncated, aborted, state, leak = flags
    return (
        (i_sum & ((1 << 48) - 1))
        | ((q_sum & ((1 << 48) - 1)) << 48)
        | ((seq & 0xFFFF) << 96)
        | (tone << 112)
        | (state << 116)
        | (leak << 117)
        | (truncated << 118)
        | (aborted << 119)
    )


def read(handle, name, cycle):
    text = str(handle.value)
    if any(bit not in "01" for bit in text):
        raise AssertionError(f"{name} unknown in cycle {cycle}: {text}")
    return int(text, 2)


class StreamBench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        self.tones = tone_count()
        self.rng = random.Random(seed)
        self.sent = [[] for _ in range(self.tones)]
        self.cycle = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_record.value = 0
        dut.i_tready.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    async def run(self, cycles, rate, ready):
        """Drive cycles with a record chance per tone and a ready function of the cycle."""
        dut = self.dut
        errors = []
        waiting = [[] for _ in range(self.tones)]
        drops = [0] * self.tones
        pending_drop = [None] * self.tones
        transfers = 0
        previous = None
        for step in range(cycles + 80):
            await RisingEdge(dut.i_clk)
            cycle = self.cycle
            self.cycle += 1
            packed = 0
            arrivals = [None] * self.tones
            for tone in range(self.tones):
                if step < cycles and self.rng.random() < rate[tone]:
                    seq = len(self.sent[tone]) & 0xFFFF
                    flags = tuple(self.rng.getrandbits(1) for _ in range(4))
                    i_sum = self.rng.getrandbits(48) - (1 << 47)
                    q_sum = self.rng.getrandbits(48) - (1 << 47)
                    packed |= pack_result(seq, flags, i_sum, q_sum, self.rng.getrandbits(3),
                                          self.rng.getrandbits(24)) << (RESULT_W * tone)
                    record = expected_record(tone, seq, flags, i_sum, q_sum)
                    self.sent[tone].append(record)
                    arrivals[tone] = record
            tready = int(ready(step)) if step < cycles else 1
            dut.i_record.value = packed
            dut.i_tready.value = tready
            await ReadOnly()
            tdata = read(dut.o_tdata, "o_tdata", cycle)
            tkeep = read(dut.o_tkeep, "o_tkeep", cycle)
            tvalid = read(dut.o_tvalid, "o_tvalid", cycle)
            drop = read(dut.o_drop, "o_drop", cycle)
            # Stream rules
            if tvalid != int(tkeep != 0):
                errors.append(f"cycle {cycle}: tvalid {tvalid} with tkeep {tkeep:#x}")
            if previous is not None and previous[0] and not previous[1]:
                if (tdata, tkeep) != previous[2]:
                    errors.append(f"cycle {cycle}: transfer changed while stalled")
            # Drops are reported one cycle after the record that found no room
            for tone in range(self.tones):
                if (drop >> tone) & 1:
                    if pending_drop[tone] is None:
                        errors.append(f"cycle {cycle}: tone {tone} drop without an arrival")
                    else:
                        record, in_flight = pending_drop[tone]
                        waiting[tone].remove(record)
                        drops[tone] += 1
                        if in_flight < STAGING:
                            errors.append(f"cycle {cycle}: tone {tone} dropped a record with "
                                          f"{in_flight} waiting, staging holds {STAGING}")
                pending_drop[tone] = None
            # Accepted slots leave in order
            if tvalid and tready:
                transfers += 1
                for tone in range(self.tones):
                    keep = (tkeep >> (KEEP_W * tone)) & 0xFFFF
                    slot = (tdata >> (RECORD_W * tone)) & ((1 << RECORD_W) - 1)
                    if keep not in (0, 0xFFFF):
                        errors.append(f"cycle {cycle}: tone {tone} partial keep {keep:#x}")
                    if keep:
                        if not waiting[tone]:
                            errors.append(f"cycle {cycle}: tone {tone} record with none owed")
                        elif slot != waiting[tone][0]:
                            errors.append(f"cycle {cycle}: tone {tone} record {slot:#x}, "
                                          f"expected {waiting[tone][0]:#x}")
                        else:
                            waiting[tone].pop(0)
                    elif slot:
                        errors.append(f"cycle {cycle}: tone {tone} empty slot with data")
            for tone in range(self.tones):
                if arrivals[tone] is not None:
                    pending_drop[tone] = (arrivals[tone], len(waiting[tone]))
                    waiting[tone].append(arrivals[tone])
            previous = (tvalid, tready, (tdata, tkeep))
        for tone in range(self.tones):
            if waiting[tone]:
                errors.append(f"tone {tone}: {len(waiting[tone])} records never left")
        sent = [len(s) for s in self.sent]
        print(f"{self.name}: {transfers} transfers, records per tone {sent}, drops {drops}")
        for line in errors[:20]:
            print(f"{self.name}: MISMATCH {line}")
        assert not errors, f"{self.name}: {len(errors)} mismatches"
        return drops


@cocotb.test()
async def test_full_rate_ready(dut):
    """Every tone gives a record in every cycle with tready high: nothing is dropped."""
    bench = StreamBench(dut, "full_rate", 301)

    async def body():
        await bench.reset()
        drops = await bench.run(2000, [1.0] * bench.tones, lambda step: True)
        assert sum(drops) == 0, f"drops {drops} with tready high"

    await guarded(dut, body(), 2200, "full_rate")


@cocotb.test()
async def test_backpressure(dut):
    """Long and short stalls at several rates: order kept, drops only with a full staging."""
    bench = StreamBench(dut, "backpressure", 302)
    pattern = random.Random(303)
    stalls = set()
    step = 50
    while step < 5000:
        length = pattern.choice((1, 2, 5, 17, 30, 60, 200))
        stalls.update(range(step, step + length))
        step += length + pattern.choice((1, 3, 10, 40))

    async def body():
        await bench.reset()
        rates = [1.0, 0.5, 0.9, 0.1, 0.7, 0.3, 1.0, 0.05][: bench.tones]
        rates += [0.6] * (bench.tones - len(rates))
        drops = await bench.run(5000, rates, lambda s: s not in stalls)
        assert drops[0] > 0, "the full-rate tone never filled its staging"

    await guarded(dut, body(), 5300, "backpressure")


@cocotb.test()
async def test_staging_depth(dut):
    """A stall from the first record: each tone keeps the offered record and sixteen more."""
    bench = StreamBench(dut, "staging_depth", 304)

    async def body():
        await bench.reset()
        drops = await bench.run(60, [1.0] * bench.tones, lambda s: s >= 50)
        kept = [len(bench.sent[t]) - drops[t] for t in range(bench.tones)]
        print(f"staging_depth: kept {kept} of {[len(s) for s in bench.sent]} through a stall")
        # Sixteen staged, perhaps the offered one besides, and ten taken after the stall
        assert all(STAGING + 10 <= k <= STAGING + 1 + 10 for k in kept), f"kept {kept}"

    await guarded(dut, body(), 300, "staging_depth")
