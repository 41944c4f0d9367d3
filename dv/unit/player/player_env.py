"""Pulse player environment: sequences, scoreboard, base sequence and base test."""

from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, gather, select
from pyuvm import ConfigDB, uvm_env, uvm_scoreboard, uvm_sequence, uvm_subscriber

from bench_clock import ClockedTest
from model import dsp
from player_bench import (
    ACCESS_LIMIT,
    CMD_W,
    ENV_ADDR_BIT,
    ENV_DATA_MASK,
    ENV_VALID_BIT,
    ENV_WRITE_BIT,
    RESET_CYCLES,
    BenchClock,
    ControlAgent,
    ControlItem,
    DacAgent,
    EnvAgent,
    EnvItem,
    ReadyItem,
    ResetItem,
    pack_cmd,
    pack_start,
    pack_waves,
    unpack_samples,
)
from player_ref import (
    CMD_LEAD,
    ENV_WAIT,
    ENV_WORDS,
    SAMPLES_PER_WORD,
    EnvRequest,
    PlayerReference,
    unpack_env_word,
)


def random_envelope(rng, limit=23000):
    return [(rng.randint(-limit, limit), rng.randint(-limit, limit)) for _ in range(ENV_WORDS * 8)]


# Sequences of the agents


class ResetSequence(uvm_sequence):
    async def body(self):
        item = ResetItem()
        await self.start_item(item)
        await self.finish_item(item)


class ControlSequence(uvm_sequence):
    """Every plan cycle of the timebase, the starts, the commands and the waveform
    table, then idle inputs. Junk fills the command fields without a command."""

    def __init__(self, name, plan):
        super().__init__(name)
        self.plan = plan

    async def body(self):
        plan = self.plan
        waves = None
        for cycle, (word, running, stop, _, preroll) in enumerate(plan.cycles):
            junk = plan.rng.getrandbits(CMD_W - 1) if plan.junk else 0
            if cycle in plan.feedback:
                fb_start = pack_start(*plan.feedback[cycle])
            else:
                fb_start = (junk & 0x7F) if plan.junk else 0
            commands = []
            for table in (plan.plays, plan.freqs, plan.phases):
                if cycle in table:
                    target, offset, arg = table[cycle]
                    commands.append(pack_cmd(target, offset, arg))
                else:
                    commands.append(junk)
            table = plan.waves_at(cycle)
            packed = None
            if table is not waves:
                packed = pack_waves(table)
                waves = table
            item = ControlItem(f"cycle_{cycle}", cycle, word, running, preroll, stop, fb_start,
                               *commands, waves=packed)
            await self.start_item(item)
            await self.finish_item(item)
        item = ControlItem("end", len(plan.cycles))
        item.idle = True
        await self.start_item(item)
        await self.finish_item(item)


class ReadySequence(uvm_sequence):
    """DAC tready in every plan cycle."""

    def __init__(self, name, plan):
        super().__init__(name)
        self.plan = plan

    async def body(self):
        for cycle in range(len(self.plan.cycles)):
            item = ReadyItem(f"cycle_{cycle}", cycle, cycle not in self.plan.tready_low)
            await self.start_item(item)
            await self.finish_item(item)


class LoadSequence(uvm_sequence):
    """Writes a whole envelope through the access port while the player is idle."""

    def __init__(self, name, envelope):
        super().__init__(name)
        self.envelope = envelope
        self.cycles = 0

    async def body(self):
        for addr in range(ENV_WORDS):
            data = self.envelope[SAMPLES_PER_WORD * addr : SAMPLES_PER_WORD * (addr + 1)]
            item = EnvItem(self.get_name(), EnvRequest(True, addr, tuple(data)), load=True)
            await self.start_item(item)
            await self.finish_item(item)
            self.cycles += item.waited


class AccessSequence(uvm_sequence):
    """The plan's envelope accesses, oldest due first."""

    def __init__(self, name, plan):
        super().__init__(name)
        self.plan = plan

    async def body(self):
        last = len(self.plan.cycles) - 1
        for request in sorted(self.plan.requests, key=lambda r: r.not_before):
            item = EnvItem(self.plan.name, request, last_cycle=last)
            await self.start_item(item)
            await self.finish_item(item)


# Scoreboard


class DacBoard(uvm_subscriber):
    """Keeps the DAC word and the events of every plan cycle. DAC words out of
    reset and before the plan must be zero."""

    def build_phase(self):
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.begin(None)

    def begin(self, length):
        self.length = length
        self.dac = {}
        self.collisions = []
        self.stalls = []

    def write(self, sample):
        cycle = self.clock.cycle()
        if cycle is None or cycle < 0:
            assert sample.tdata == 0, f"DAC word {sample.tdata:#x} while idle, edge {sample.edge}"
            return
        if self.length is None or cycle >= self.length:
            return
        self.dac[cycle] = sample.tdata
        if sample.collision:
            self.collisions.append(cycle)
        if sample.stall:
            self.stalls.append(cycle)


class EnvBoard(uvm_subscriber):
    """Keeps what the envelope access port shows: accepted accesses, read responses,
    ready without a request and grants that differ from the reported bank state."""

    def build_phase(self):
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.load_writes = []
        self.begin(None)

    def begin(self, length):
        self.length = length
        self.accepted = []
        self.responses = []
        self.early_responses = []
        self.stray_ready = []
        self.grant_mismatch = []

    def write(self, sample):
        cycle = self.clock.cycle()
        in_plan = cycle is not None and self.length is not None and 0 <= cycle < self.length
        valid = sample.request >> ENV_VALID_BIT & 1
        # A request is granted exactly when its bank is reported free
        bank = sample.request >> ENV_ADDR_BIT & 1
        if valid and sample.ready != (sample.bank_free >> bank & 1) and in_plan:
            self.grant_mismatch.append(cycle)
        if valid and sample.ready:
            access = (bool(sample.request >> ENV_WRITE_BIT & 1), sample.request >> ENV_ADDR_BIT & 0x1FF,
                      unpack_env_word(sample.request & ENV_DATA_MASK))
            if in_plan:
                self.accepted.append((cycle,) + access)
            elif cycle is None or cycle < 0:
                self.load_writes.append(access)
        elif sample.ready and in_plan:
            self.stray_ready.append(cycle)
        if sample.rsp_valid:
            if in_plan:
                self.responses.append((cycle, sample.rdata))
            elif cycle is None or cycle < 0:
                self.early_responses.append(sample.edge)


class PlayerScoreboard(uvm_scoreboard):
    """Compares every DAC word, event and envelope access of a plan with the
    reference, and gives the figures that the tests quote."""

    def build_phase(self):
        self.dac_board = DacBoard("dac_board", self)
        self.env_board = EnvBoard("env_board", self)
        self.envelope = None
        self.read_latencies = []
        self.access_waits = []
        self.placed = Counter()
        self.withdrawn = Counter()

    def begin(self, plan, envelope):
        self.name = plan.name
        self.envelope = list(envelope)
        self.dac_board.begin(len(plan.cycles))
        self.env_board.begin(len(plan.cycles))

    @property
    def dac(self):
        return self.dac_board.dac

    @property
    def collisions(self):
        return self.dac_board.collisions

    @property
    def stalls(self):
        return self.dac_board.stalls

    def check(self, plan, reference=None):
        """Compare every DAC word and event with the reference, print figures."""
        reference = reference or PlayerReference(plan, self.envelope)
        problems = self._check_load()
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
        missing = [cycle for cycle in range(len(plan.cycles)) if cycle not in self.dac]
        if missing:
            problems.append(f"no DAC word seen in {len(missing)} plan cycles, first {missing[0]}")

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

    def _check_load(self):
        """The accesses seen while idle are exactly the envelope's writes, in order."""
        board = self.env_board
        expected = [(True, addr, tuple(self.envelope[8 * addr : 8 * addr + 8])) for addr in range(ENV_WORDS)]
        problems = []
        if board.load_writes != expected:
            first = next((i for i, (a, b) in enumerate(zip(board.load_writes, expected)) if a != b),
                         min(len(board.load_writes), len(expected)))
            problems.append(f"{len(board.load_writes)} envelope accesses accepted while idle, "
                            f"{len(expected)} writes loaded, first difference at access {first}")
        if board.early_responses:
            problems.append(f"read responses before the plan, first at edge {board.early_responses[0]}")
        return problems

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
        board = self.env_board
        problems = []
        memory = [tuple(self.envelope[8 * a : 8 * a + 8]) for a in range(ENV_WORDS)]
        reads = []
        waits = []
        placed = Counter()
        withdrawn = Counter()
        done = [r for r in plan.requests if r.accepted is not None or r.withdrawn is not None]
        done.sort(key=lambda r: r.accepted if r.accepted is not None else r.withdrawn)
        # The accesses the port took are the ones the driver saw accepted
        offered = [(r.accepted, r.write, r.addr, r.data if r.write else None)
                   for r in done if r.accepted is not None]
        taken = [(cycle, write, addr, data if write else None) for cycle, write, addr, data in board.accepted]
        if offered != taken:
            problems.append(f"{len(taken)} envelope accesses taken at the port, {len(offered)} placed by the driver")
        for request in done:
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
        if len(board.responses) != len(reads):
            problems.append(f"{len(board.responses)} read responses for {len(reads)} accepted reads")
        latencies = Counter()
        for (request, expected), (cycle, rdata) in zip(reads, board.responses):
            latencies[cycle - request.accepted] += 1
            request.response = cycle
            request.rdata = unpack_env_word(rdata)
            if request.rdata != expected:
                problems.append(f"read of word {request.addr}: {request.rdata} expected {expected}")
        if len(latencies) > 1:
            problems.append(f"read latency not fixed: {sorted(latencies.items())}")
        if plan.all_placed and sum(withdrawn.values()):
            problems.append(f"{sum(withdrawn.values())} accesses withdrawn after {ENV_WAIT} cycles, none expected")
        if board.grant_mismatch:
            problems.append(f"o_env_req_ready differs from o_env_bank_free in {len(board.grant_mismatch)}"
                            f" cycles, first {board.grant_mismatch[0]}")
        if board.stray_ready:
            problems.append(f"o_env_req_ready high without a request in {len(board.stray_ready)} cycles,"
                            f" first {board.stray_ready[0]}")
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


class PlayerEnv(uvm_env):
    def build_phase(self):
        self.control = ControlAgent("control", self)
        self.dac = DacAgent("dac", self)
        self.envelope = EnvAgent("envelope", self)
        self.scoreboard = PlayerScoreboard("scoreboard", self)

    def connect_phase(self):
        self.dac.monitor.ap.connect(self.scoreboard.dac_board.analysis_export)
        self.envelope.monitor.ap.connect(self.scoreboard.env_board.analysis_export)


# Base sequence and base test


async def watchdog(clock, limit, name):
    """Fail the test when it runs past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


class PlayerSequence(uvm_sequence):
    """A scenario on the player. Its body builds a plan and runs it with `run_plan`."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None

    async def run_plan(self, plan, envelope):
        """Reset, load the envelope, drive the plan under a watchdog and compare.
        Returns the scoreboard, which holds what was seen, and the reference."""
        env = self.env
        clock = env.clock
        board = env.scoreboard

        async def body():
            # Queue the load first, so that its first write is offered in the cycle that ends reset
            load = LoadSequence(plan.name, envelope)
            loading = cocotb.start_soon(load.start(env.envelope.sequencer))
            await ResetSequence("reset").start(env.control.sequencer)
            await loading
            print(f"{plan.name}: loaded {ENV_WORDS} envelope words in {load.cycles} idle cycles")

            # Start the plan one idle cycle after the last load write was taken
            board.begin(plan, envelope)
            clock.origin = clock.edge() + 2
            await gather(ControlSequence("control", plan).start(env.control.sequencer),
                         ReadySequence("ready", plan).start(env.dac.sequencer),
                         AccessSequence("accesses", plan).start(env.envelope.sequencer))
            print(f"{plan.name}: drove {len(plan.cycles)} cycles, {len(plan.runs)} runs")
            return board.check(plan)

        limit = RESET_CYCLES + ENV_WORDS * ACCESS_LIMIT + len(plan.cycles) + 100
        _, reference = await select(body(), watchdog(env.dut.i_clk, limit, plan.name))
        return board, reference


class PlayerTest(ClockedTest):
    env_class = PlayerEnv
    clock_class = BenchClock
