"""Pulse player testbench harness."""

from collections import Counter

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, select

from model import dsp
from player_ref import (
    CMD_LEAD,
    ENV_WAIT,
    ENV_WORDS,
    SAMPLES_PER_WORD,
    PlayerReference,
    pack_env_word,
    unpack_env_word,
)

RESET_CYCLES = 4
CMD_W = 60
TAG_MASK = (1 << 24) - 1
ENV_ADDR_BIT = 256
ENV_WRITE_BIT = 265
ENV_VALID_BIT = 266
# Largest wait for an envelope access while idle
ACCESS_LIMIT = 64


def pack_cmd(word, offset, arg):
    return (1 << 59) | ((word & TAG_MASK) << 35) | ((offset & 7) << 32) | (arg & 0xFFFFFFFF)


def pack_start(offset, wave):
    return (1 << 7) | ((offset & 7) << 4) | (wave & 0xF)


def pack_waves(table):
    value = 0
    for index, item in enumerate(table):
        value |= item.pack() << (20 * index)
    return value


def pack_request(request):
    value = (1 << ENV_VALID_BIT) | (int(request.write) << ENV_WRITE_BIT)
    value |= (request.addr & 0x1FF) << ENV_ADDR_BIT
    if request.write:
        value |= pack_env_word(request.data)
    return value


def unpack_samples(value):
    return np.frombuffer(int(value).to_bytes(16, "little"), dtype="<i2").astype(np.int64)


def read_unsigned(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


def random_envelope(rng, limit=23000):
    return [(rng.randint(-limit, limit), rng.randint(-limit, limit)) for _ in range(ENV_WORDS * 8)]


class PlayerBench:
    """Drives etq_pulse_player as the timebase, sequencer, branch unit and registers do."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.envelope = None
        self.read_latencies = []
        self.access_waits = []
        self.placed = Counter()
        self.withdrawn = Counter()
        dut.i_rst_n.value = 0
        self._idle_inputs()
        dut.i_wave_table.value = 0
        dut.i_env_req.value = 0
        dut.i_dac_tready.value = 1
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))

    def _idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_preroll.value = 0
        dut.i_stop.value = 0
        dut.i_fb_start.value = 0
        dut.i_play_cmd.value = 0
        dut.i_freq_cmd.value = 0
        dut.i_phase_cmd.value = 0

    async def reset(self):
        dut = self.dut
        for cycle in range(RESET_CYCLES):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if cycle:
                self._check_reset_outputs()
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await ReadOnly()
        await RisingEdge(dut.i_clk)

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("o_dac_tvalid", "o_env_req_ready", "o_env_rsp_valid", "o_dac_tdata"):
            value = read_unsigned(getattr(dut, name), name, "reset")
            assert value == 0, f"{self.name}: {name} is {value:#x} during reset"

    def _sample_common(self, cycle):
        dut = self.dut
        tvalid = read_unsigned(dut.o_dac_tvalid, "o_dac_tvalid", cycle)
        assert tvalid == 1, f"{self.name}: o_dac_tvalid low in cycle {cycle}"
        return read_unsigned(dut.o_dac_tdata, "o_dac_tdata", cycle)

    async def load(self, envelope, readback=8):
        """Write a whole envelope through the access port while idle, then read some words back."""
        dut = self.dut
        self.envelope = list(envelope)
        cycles = 0
        for addr in range(ENV_WORDS):
            data = self.envelope[SAMPLES_PER_WORD * addr : SAMPLES_PER_WORD * (addr + 1)]
            value = pack_env_word(data) | (1 << ENV_VALID_BIT) | (1 << ENV_WRITE_BIT)
            value |= addr << ENV_ADDR_BIT
            dut.i_env_req.value = value
            for wait in range(ACCESS_LIMIT):
                await ReadOnly()
                cycles += 1
                tdata = self._sample_common(f"load {cycles}")
                assert tdata == 0, f"{self.name}: DAC word {tdata:#x} while idle"
                accepted = read_unsigned(dut.o_env_req_ready, "o_env_req_ready", cycles)
                await RisingEdge(dut.i_clk)
                if accepted:
                    break
            else:
                raise AssertionError(f"{self.name}: envelope write {addr} not accepted while idle")
        dut.i_env_req.value = 0
        print(f"{self.name}: loaded {ENV_WORDS} envelope words in {cycles} idle cycles")

    async def execute(self, plan):
        """Drive every cycle of the plan, record DAC words and events."""
        dut = self.dut
        self.dac = {}
        self.collisions = []
        self.stalls = []
        self.responses = []
        self.stray_ready = []
        requests = sorted(plan.requests, key=lambda r: r.not_before)
        pending = 0
        waves = None
        for cycle, (word, running, stop, _, preroll) in enumerate(plan.cycles):
            # Drive the timebase and the starts and commands for this cycle
            await RisingEdge(dut.i_clk)
            dut.i_word.value = word
            dut.i_running.value = int(running)
            dut.i_preroll.value = int(preroll)
            dut.i_stop.value = int(stop)
            junk = plan.rng.getrandbits(CMD_W - 1) if plan.junk else 0
            if cycle in plan.feedback:
                dut.i_fb_start.value = pack_start(*plan.feedback[cycle])
            else:
                dut.i_fb_start.value = (junk & 0x7F) if plan.junk else 0
            for handle, table in (
                (dut.i_play_cmd, plan.plays),
                (dut.i_freq_cmd, plan.freqs),
                (dut.i_phase_cmd, plan.phases),
            ):
                if cycle in table:
                    target, offset, arg = table[cycle]
                    handle.value = pack_cmd(target, offset, arg)
                else:
                    handle.value = junk
            table = plan.waves_at(cycle)
            if table is not waves:
                dut.i_wave_table.value = pack_waves(table)
                waves = table
            dut.i_dac_tready.value = int(cycle not in plan.tready_low)

            # Offer the oldest envelope request that is due, for ENV_WAIT cycles at most, as the
            # register file does
            request = None
            if pending < len(requests) and requests[pending].not_before <= cycle:
                request = requests[pending]
                if request.presented is None:
                    request.presented = cycle
                dut.i_env_req.value = pack_request(request)
            else:
                dut.i_env_req.value = 0

            # Record the DAC word and events
            await ReadOnly()
            self.dac[cycle] = self._sample_common(cycle)
            if read_unsigned(dut.o_collision, "o_collision", cycle):
                self.collisions.append(cycle)
            if read_unsigned(dut.o_dac_stall, "o_dac_stall", cycle):
                self.stalls.append(cycle)
            ready = read_unsigned(dut.o_env_req_ready, "o_env_req_ready", cycle)
            if request is not None and ready:
                request.accepted = cycle
                pending += 1
            elif request is not None and cycle - request.presented == ENV_WAIT - 1:
                request.withdrawn = cycle
                pending += 1
            elif ready:
                self.stray_ready.append(cycle)
            if read_unsigned(dut.o_env_rsp_valid, "o_env_rsp_valid", cycle):
                rdata = read_unsigned(dut.o_env_rsp_rdata, "o_env_rsp_rdata", cycle)
                self.responses.append((cycle, rdata))
        await RisingEdge(dut.i_clk)
        self._idle_inputs()
        dut.i_env_req.value = 0
        print(f"{self.name}: drove {len(plan.cycles)} cycles, {len(plan.runs)} runs")

    def check(self, plan, reference=None):
        """Compare every DAC word and event with the reference, print figures."""
        reference = reference or PlayerReference(plan, self.envelope)
        problems = []
        worst = 0.0
        played_total = 0
        zero_total = 0
        racing_total = 0
        running_cycles = {}
        # Compare running words sample by sample
        for run in plan.runs:
            ideal, played, alternative = reference.run_samples(run)
            racing_total += int(np.sum(~np.isnan(alternative)))
            for word in range(run.stop_word + 1):
                running_cycles[run.cycle(word)] = (run, word)
            for word in range(run.stop_word + 1):
                cycle = run.cycle(word)
                got = unpack_samples(self.dac[cycle])
                span = slice(SAMPLES_PER_WORD * word, SAMPLES_PER_WORD * (word + 1))
                want = ideal[span]
                mask = played[span]
                alt = alternative[span]
                error = np.where(mask, np.abs(got - want), 0.0)
                alt_error = np.where(mask & ~np.isnan(alt), np.abs(got - np.nan_to_num(alt)), np.inf)
                error = np.minimum(error, alt_error)
                bad = (mask & (error > dsp.PLAYER_TOLERANCE)) | (~mask & (got != 0))
                played_total += int(mask.sum())
                zero_total += int((~mask).sum())
                if mask.any():
                    worst = max(worst, float(error[mask].max()))
                for lane in np.nonzero(bad)[0]:
                    sample = SAMPLES_PER_WORD * word + int(lane)
                    what = f"{want[lane]:.2f}" if mask[lane] else "0 (not played)"
                    problems.append(
                        f"run {run.index} word {word} offset {lane} (sample {sample}): "
                        f"expected {what}, seen {int(got[lane])}"
                    )
        # Check zeros while not running
        for cycle, value in self.dac.items():
            if cycle not in running_cycles and value != 0:
                word = plan.cycles[cycle][0]
                problems.append(f"cycle {cycle} (word {word}, not running): DAC word {value:#034x}")

        problems += self._check_collisions(plan, reference)
        problems += self._check_stalls(plan)
        problems += self._check_accesses(plan)

        print(
            f"{self.name}: {len(reference.played_starts)} pulses, {played_total} played samples, "
            f"worst error {worst:.2f} LSB (tolerance {dsp.PLAYER_TOLERANCE}), "
            f"{zero_total} unplayed samples and {len(self.dac) - len(running_cycles)} idle words checked"
        )
        if racing_total:
            print(f"{self.name}: {racing_total} samples raced an envelope write, old or new accepted")
        for line in problems[:40]:
            print(f"{self.name}: MISMATCH {line}")
        if len(problems) > 40:
            print(f"{self.name}: ... {len(problems) - 40} more")
        assert not problems, f"{self.name}: {len(problems)} mismatches against the reference"
        return reference

    def _check_collisions(self, plan, reference):
        """Pair collision pulses with feedback and PLAY pairs in order, at one fixed delay."""
        pairs = sorted(run.cycle(word) for run, word in reference.collisions)
        if not pairs and not self.collisions:
            return []
        if len(pairs) != len(self.collisions):
            return [f"{len(self.collisions)} collision pulses for {len(pairs)} feedback and PLAY pairs"]
        delays = Counter(pulse - cycle for pulse, cycle in zip(self.collisions, pairs))
        if len(delays) != 1 or not -CMD_LEAD <= next(iter(delays)) <= 0:
            return [f"collision pulses at delays {sorted(delays.items())} from their pulse words"]
        print(
            f"{self.name}: {len(pairs)} collision pulses for {len(pairs)} feedback and PLAY pairs, "
            f"each in the cycle of word T {next(iter(delays)):+d}"
        )
        return []

    def _check_stalls(self, plan):
        # Stalls count in running cycles outside the pre-roll
        low = sorted(c for c in plan.tready_low if plan.cycles[c][1] and not plan.cycles[c][4])
        if not low and not self.stalls:
            return []
        if len(low) != len(self.stalls):
            return [f"{len(self.stalls)} DAC stall pulses for {len(low)} running cycles with tready low"]
        delays = Counter(s - c for s, c in zip(self.stalls, low))
        if len(delays) != 1:
            return [f"DAC stall pulses at varying delays from tready low: {sorted(delays.items())}"]
        print(
            f"{self.name}: {len(self.stalls)} DAC stall pulses for {len(low)} running cycles with tready low "
            f"(of {len(plan.tready_low)} low cycles), delay {next(iter(delays))} cycles"
        )
        return []

    def _check_accesses(self, plan):
        if not plan.requests:
            return []
        problems = []
        memory = [tuple(self.envelope[8 * a : 8 * a + 8]) for a in range(ENV_WORDS)]
        reads = []
        waits = []
        placed = Counter()
        withdrawn = Counter()
        done = [r for r in plan.requests if r.accepted is not None or r.withdrawn is not None]
        for request in sorted(done, key=lambda r: r.accepted if r.accepted is not None else r.withdrawn):
            what = "write" if request.write else "read"
            bank = request.addr & 1
            if request.accepted is None:
                # A withdrawn request must leave the RAM and the read port untouched
                withdrawn[(what, bank)] += 1
                continue
            placed[(what, bank)] += 1
            waits.append(request.accepted - request.presented)
            if request.accepted - request.presented >= ENV_WAIT:
                problems.append(f"envelope {what} of word {request.addr} accepted after it was withdrawn")
            if request.write:
                memory[request.addr] = request.data
            else:
                reads.append((request, memory[request.addr]))
        missing = [r for r in plan.requests if r not in done]
        if missing:
            problems.append(f"{len(missing)} envelope accesses never offered, first word {missing[0].addr}")
        if len(self.responses) != len(reads):
            problems.append(f"{len(self.responses)} read responses for {len(reads)} accepted reads")
        latencies = Counter()
        for (request, expected), (cycle, rdata) in zip(reads, self.responses):
            latencies[cycle - request.accepted] += 1
            request.response = cycle
            request.rdata = unpack_env_word(rdata)
            if request.rdata != expected:
                problems.append(f"read of word {request.addr}: {request.rdata} expected {expected}")
        if len(latencies) > 1:
            problems.append(f"read latency not fixed: {sorted(latencies.items())}")
        if plan.all_placed and sum(withdrawn.values()):
            problems.append(f"{sum(withdrawn.values())} accesses withdrawn after {ENV_WAIT} cycles, none expected")
        if self.stray_ready:
            problems.append(f"o_env_req_ready high without a request in {len(self.stray_ready)} cycles,"
                            f" first {self.stray_ready[0]}")
        self.read_latencies = sorted(latencies)
        self.access_waits = waits
        self.placed = placed
        self.withdrawn = withdrawn
        print(
            f"{self.name}: {len(waits)} envelope accesses placed, waits {min(waits, default=0)} to "
            f"{max(waits, default=0)} cycles, {len(reads)} reads with latency {sorted(latencies)}"
        )
        for (what, bank) in sorted(set(placed) | set(withdrawn)):
            print(f"{self.name}: bank {bank} {what}s: {placed[(what, bank)]} placed,"
                  f" {withdrawn[(what, bank)]} withdrawn after {ENV_WAIT} cycles")
        return problems


async def watchdog(clock, limit, name):
    """Fail the test when it runs past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def guarded(dut, body, limit, name):
    """Run a test body under a cycle watchdog."""
    await select(body, watchdog(dut.i_clk, limit, name))


async def run_plan(dut, plan, envelope):
    """Reset, load the envelope, drive the plan under a watchdog and compare."""
    bench = PlayerBench(dut, plan.name)
    holder = {}

    async def body():
        await bench.reset()
        await bench.load(envelope)
        await bench.execute(plan)
        holder["reference"] = bench.check(plan)

    limit = RESET_CYCLES + ENV_WORDS * ACCESS_LIMIT + len(plan.cycles) + 100
    await guarded(dut, body(), limit, plan.name)
    return bench, holder["reference"]
