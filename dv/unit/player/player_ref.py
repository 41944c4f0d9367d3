"""Pulse player reference and stimulus plan."""

import random
from collections import defaultdict
from dataclasses import dataclass, field

import numpy as np

from model import dsp

SAMPLES_PER_WORD = 8
CMD_LEAD = 15
PLAYER_LEAD = 12
STOP_DRAIN = 64
WAVES = 16
ENV_SAMPLES = 4096
ENV_WORDS = ENV_SAMPLES // SAMPLES_PER_WORD
START_UNIT = 16
LEAD = 16
# Cycles that the register file offers an envelope access before it withdraws it
ENV_WAIT = 32
# A write accepted this many cycles or more before a word's cycle is in that word's samples
ENV_SETTLE = 17


@dataclass(frozen=True)
class Wave:
    """Waveform table entry: START in units of 16 samples and LENGTH."""

    start: int = 0
    length: int = 1

    def pack(self):
        return ((self.length - 1) & 0xFFF) << 8 | (self.start & 0xFF)


def wave_table(entries):
    table = [Wave()] * WAVES
    for index, item in entries.items():
        table[index] = item
    return tuple(table)


@dataclass
class Start:
    """A pulse start, from a PLAY command or a feedback start."""

    kind: str
    word: int
    offset: int
    wave: int
    dropped: bool = False

    @property
    def sample(self):
        return SAMPLES_PER_WORD * self.word + self.offset


@dataclass
class EnvRequest:
    """One envelope access through the player's port."""

    write: bool
    addr: int
    data: tuple = ()
    not_before: int = 0
    presented: int | None = None
    accepted: int | None = None
    withdrawn: int | None = None
    response: int | None = None
    rdata: tuple | None = None


@dataclass
class Run:
    """One run from its first running cycle to the end of its drain."""

    plan: object
    index: int
    first_cycle: int
    stop_word: int
    preroll: int = 0
    starts: list = field(default_factory=list)
    freq_cmds: dict = field(default_factory=dict)
    phase_cmds: dict = field(default_factory=dict)

    def cycle(self, word):
        return self.first_cycle + self.preroll + word

    def _arrival(self, word, lead, what):
        arrival = word - lead
        assert -self.preroll <= arrival < self.stop_word, f"{what} for word {word} arrives outside the run"
        return self.cycle(arrival)

    def play(self, word, offset, wave):
        assert all(not (s.kind == "play" and s.word == word) for s in self.starts), "two PLAYs in a word"
        cycle = self._arrival(word, CMD_LEAD, "PLAY")
        start = Start("play", word, offset, wave)
        self.starts.append(start)
        self.plan.plays[cycle] = (word, offset, wave)
        return start

    def feedback(self, word, wave, offset=0):
        assert all(not (s.kind == "feedback" and s.word == word) for s in self.starts)
        cycle = self._arrival(word, PLAYER_LEAD, "feedback start")
        start = Start("feedback", word, offset, wave)
        self.starts.append(start)
        self.plan.feedback[cycle] = (offset, wave)
        return start

    def freq(self, word, offset, value):
        assert word not in self.freq_cmds, "two SET_FREQ in a word"
        self.plan.freqs[self._arrival(word, CMD_LEAD, "SET_FREQ")] = (word, offset, value)
        self.freq_cmds[word] = (offset, dsp.to_signed(value, 32))

    def phase(self, word, offset, value):
        assert word not in self.phase_cmds, "two SET_PHASE in a word"
        self.plan.phases[self._arrival(word, CMD_LEAD, "SET_PHASE")] = (word, offset, value)
        self.phase_cmds[word] = (offset, value & 0xFFFFFFFF)

    def waves(self, word, table):
        self.plan.set_waves(self.cycle(word), table)


class Plan:
    """Cycle schedule of the player's inputs."""

    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.cycles = []
        self.runs = []
        self.plays = {}
        self.feedback = {}
        self.freqs = {}
        self.phases = {}
        self.waves_timeline = [(0, wave_table({}))]
        self.requests = []
        self.tready_low = set()
        self.junk = False
        # Whether every envelope access must be placed before it is withdrawn
        self.all_placed = True

    def idle(self, count):
        for _ in range(count):
            self.cycles.append((0, False, False, None, False))

    def run(self, words, preroll=0):
        """Add a run of words running cycles, the last being the stop cycle, and its drain.
        With `preroll`, the run begins with that many pre-roll cycles on words -preroll to -1."""
        first = len(self.cycles)
        stop = words - 1
        index = len(self.runs)
        for word in range(-preroll, 0):
            self.cycles.append((word % (1 << 61), True, False, index, True))
        for word in range(words + STOP_DRAIN):
            self.cycles.append((word, word <= stop, word == stop, index, False))
        run = Run(self, index, first, stop, preroll)
        self.runs.append(run)
        return run

    def set_waves(self, cycle, table):
        assert cycle >= self.waves_timeline[-1][0]
        self.waves_timeline.append((cycle, tuple(table)))

    def waves_at(self, cycle):
        current = self.waves_timeline[0][1]
        for start, table in self.waves_timeline:
            if start <= cycle:
                current = table
        return current

    def write(self, cycle, addr, samples):
        """Queue an envelope write of eight (EI, EQ) pairs from cycle on."""
        assert len(samples) == SAMPLES_PER_WORD
        request = EnvRequest(True, addr, tuple((int(i), int(q)) for i, q in samples), cycle)
        self.requests.append(request)
        return request

    def read(self, cycle, addr):
        request = EnvRequest(False, addr, (), cycle)
        self.requests.append(request)
        return request


def pack_env_word(samples):
    value = 0
    for index, (ei, eq) in enumerate(samples):
        value |= ((eq & 0xFFFF) << 16 | (ei & 0xFFFF)) << (32 * index)
    return value


def unpack_env_word(value):
    return tuple(
        (dsp.to_signed(value >> (32 * j), 16), dsp.to_signed(value >> (32 * j + 16), 16))
        for j in range(SAMPLES_PER_WORD)
    )


class PlayerReference:
    """Expected DAC samples of a plan, from the specification's rules."""

    def __init__(self, plan, envelope, nco=(0, 0)):
        self.plan = plan
        self.env_i = np.array([e[0] for e in envelope], dtype=np.int64)
        self.env_q = np.array([e[1] for e in envelope], dtype=np.int64)
        self.nco = nco
        self.collisions = []
        self.played_starts = []

    def resolve_starts(self, run):
        """Drop PLAYs that meet a feedback start on their word, order the rest."""
        by_word = defaultdict(list)
        for start in run.starts:
            by_word[start.word].append(start)
        kept = []
        for word in sorted(by_word):
            starts = by_word[word]
            if len(starts) == 2:
                assert word <= run.stop_word, "plan error: a collision after the stop word is not specified"
                for start in starts:
                    start.dropped = start.kind == "play"
                self.collisions.append((run, word))
            kept += [s for s in starts if not s.dropped and word <= run.stop_word]
        return sorted(kept, key=lambda s: s.sample)

    def nco_words(self, run, count):
        """F and PH in force at every sample of a run."""
        freq = np.full(count, self.nco[0], dtype=np.int64)
        phase = np.full(count, self.nco[1], dtype=np.int64)
        for table, values in ((run.freq_cmds, freq), (run.phase_cmds, phase)):
            for word in sorted(table):
                if word <= run.stop_word:
                    offset, value = table[word]
                    values[SAMPLES_PER_WORD * word + offset :] = value
        self.nco = (int(freq[-1]), int(phase[-1]))
        return freq, phase

    def envelope_for(self, run, samples, indices):
        """Envelope values of played samples, with the other value where a write races the read."""
        ei = self.env_i[indices].astype(np.float64)
        eq = self.env_q[indices].astype(np.float64)
        alt_i = np.full(ei.shape, np.nan)
        alt_q = np.full(eq.shape, np.nan)
        cycles = run.cycle(0) + samples // SAMPLES_PER_WORD
        writes = sorted(
            (r for r in self.plan.requests if r.write and r.accepted is not None), key=lambda r: r.accepted
        )
        for request in writes:
            lanes = np.nonzero(indices // SAMPLES_PER_WORD == request.addr)[0]
            if lanes.size == 0:
                continue
            new_i = np.array([request.data[j][0] for j in range(SAMPLES_PER_WORD)], dtype=np.float64)
            new_q = np.array([request.data[j][1] for j in range(SAMPLES_PER_WORD)], dtype=np.float64)
            lane_offset = indices[lanes] % SAMPLES_PER_WORD
            settled = cycles[lanes] >= request.accepted + ENV_SETTLE
            racing = (cycles[lanes] >= request.accepted) & ~settled
            ei[lanes[settled]] = new_i[lane_offset[settled]]
            eq[lanes[settled]] = new_q[lane_offset[settled]]
            alt_i[lanes[racing]] = new_i[lane_offset[racing]]
            alt_q[lanes[racing]] = new_q[lane_offset[racing]]
        return ei, eq, alt_i, alt_q

    def run_samples(self, run):
        """Ideal output, played flags and racing alternatives for every sample of a run."""
        count = SAMPLES_PER_WORD * (run.stop_word + 1)
        freq, phase = self.nco_words(run, count)
        starts = self.resolve_starts(run)
        played = np.zeros(count, dtype=bool)
        index = np.zeros(count, dtype=np.int64)
        for position, start in enumerate(starts):
            wave = self.plan.waves_at(run.cycle(start.word - PLAYER_LEAD))[start.wave]
            end = start.sample + wave.length
            if position + 1 < len(starts):
                end = min(end, starts[position + 1].sample)
            end = min(end, count)
            span = np.arange(start.sample, end)
            played[span] = True
            index[span] = (START_UNIT * wave.start + span - start.sample) % ENV_SAMPLES
            self.played_starts.append((run, start, wave, end - start.sample))
        samples = np.arange(count)
        cos, sin = dsp.nco_ideal(dsp.nco_phase(samples, freq, phase))
        ideal = np.zeros(count)
        alternative = np.full(count, np.nan)
        lanes = np.nonzero(played)[0]
        ei, eq, alt_i, alt_q = self.envelope_for(run, lanes, index[lanes])
        ideal[lanes] = dsp.player_ideal(ei, eq, cos[lanes], sin[lanes])
        racing = ~np.isnan(alt_i)
        alternative[lanes[racing]] = dsp.player_ideal(
            alt_i[racing], alt_q[racing], cos[lanes[racing]], sin[lanes[racing]]
        )
        clip = (-32768.0, 32767.0)
        return np.clip(ideal, *clip), played, np.clip(alternative, *clip)
