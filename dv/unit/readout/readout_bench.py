"""Readout line testbench harness."""

import math
import os
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import First, ReadOnly, RisingEdge

from model import dsp

SAMPLES_PER_WORD = 8
CMD_LEAD = 15
FIRST_GOOD_WORD = 16
RESULT_LATENCY = 13
DRAIN_CYCLES = 64
IDLE_CYCLES = 20
TAG_MASK = (1 << 24) - 1
FULL_SCALE_PER_SAMPLE = 1 << 30

CMD_W = 60
CFG_W = 137
RESULT_W = 144
LANES = 2


def tones():
    """TONES parameter of the build, given by the manifest."""
    return int(os.environ.get("READOUT_TONES", "2"))


def pack_cmd(word, offset, arg):
    """Pack a valid etq_cmd_t."""
    return (1 << 59) | ((word & TAG_MASK) << 35) | ((offset & 7) << 32) | (arg & 0xFFFFFFFF)


@dataclass(frozen=True)
class DiscCfg:
    """One discriminator set, fields as signed Python ints."""

    shift: int = 0
    coef_a: int = 0
    coef_b: int = 0
    thr0: int = 0
    thr1: int = 0

    def pack(self):
        return (
            ((self.shift & 0x1F) << 132)
            | ((self.coef_a & 0x3FFFF) << 114)
            | ((self.coef_b & 0x3FFFF) << 96)
            | ((self.thr0 & ((1 << 48) - 1)) << 48)
            | (self.thr1 & ((1 << 48) - 1))
        )

    def judge(self, i, q):
        return dsp.discriminate(i, q, self.shift, self.coef_a, self.coef_b, self.thr0, self.thr1)

    def mix(self, other, fields):
        """This set with the named fields taken from other."""
        values = {name: getattr(other if name in fields else self, name) for name in CFG_FIELDS}
        return DiscCfg(**values)


CFG_FIELDS = ("shift", "coef_a", "coef_b", "thr0", "thr1")


def random_cfg(rng):
    """Discriminator set with every field drawn over a useful range."""
    return DiscCfg(
        shift=rng.randrange(32),
        coef_a=rng.randrange(-(1 << 17), 1 << 17),
        coef_b=rng.randrange(-(1 << 17), 1 << 17),
        thr0=rng.randrange(-(1 << 38), 1 << 38),
        thr1=rng.randrange(-(1 << 38), 1 << 38),
    )


def as_int(handle):
    """Unsigned value of a vector or single-bit signal, ValueError when unknown."""
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def unpack_result(value):
    """Fields of one etq_result_t."""
    return {
        "valid": (value >> 143) & 1,
        "word": (value >> 119) & TAG_MASK,
        "offset": (value >> 116) & 7,
        "seq": (value >> 100) & 0xFFFF,
        "truncated": (value >> 99) & 1,
        "aborted": (value >> 98) & 1,
        "state": (value >> 97) & 1,
        "leak": (value >> 96) & 1,
        "i": dsp.to_signed(value >> 48, 48),
        "q": dsp.to_signed(value, 48),
    }


class Scenario:
    """One run: ADC samples, commands per tone and discriminator sets.

    The run has words 0 to words - 1 and stops in its last word.
    """

    def __init__(self, name, words, tone_count=None):
        self.name = name
        self.words = words
        self.tones = tone_count or tones()
        self.adc = np.zeros(SAMPLES_PER_WORD * words, dtype=np.int64)
        self.gaps = set()
        self.windows = [dict() for _ in range(self.tones)]
        self.freq_cmds = [dict() for _ in range(self.tones)]
        self.phase_cmds = [dict() for _ in range(self.tones)]
        self.disc = [[(0, DiscCfg())] for _ in range(self.tones)]

    @property
    def stop_word(self):
        return self.words - 1

    def _command_word(self, table, sample, what):
        word = sample // SAMPLES_PER_WORD
        assert word >= FIRST_GOOD_WORD, f"{what} at word {word} before word 16"
        last = self.stop_word + CMD_LEAD - 1
        assert word <= last, f"{what} at word {word} arrives after the stop cycle"
        assert word not in table, f"two {what} commands for word {word}"
        return word

    def window(self, tone, start, length):
        assert 1 <= length <= 65536
        word = self._command_word(self.windows[tone], start, "WINDOW")
        self.windows[tone][word] = (start % SAMPLES_PER_WORD, length)

    def set_freq(self, tone, sample, value):
        word = self._command_word(self.freq_cmds[tone], sample, "SET_FREQ")
        self.freq_cmds[tone][word] = (sample % SAMPLES_PER_WORD, dsp.to_signed(value, 32))

    def set_phase(self, tone, sample, value):
        word = self._command_word(self.phase_cmds[tone], sample, "SET_PHASE")
        self.phase_cmds[tone][word] = (sample % SAMPLES_PER_WORD, value & 0xFFFFFFFF)

    def set_disc(self, tone, word, cfg):
        """Drive cfg from the cycle of run word word on."""
        assert word >= self.disc[tone][-1][0]
        self.disc[tone].append((word, cfg))

    def cfg_at(self, tone, word):
        current = self.disc[tone][0][1]
        for start, cfg in self.disc[tone]:
            if start <= word:
                current = cfg
        return current

    def allowed_cfgs(self, tone, close_word):
        """Sets in force within 15 words of a close word."""
        allowed = []
        for word in range(close_word - CMD_LEAD, close_word + CMD_LEAD + 1):
            cfg = self.cfg_at(tone, word)
            if cfg not in allowed:
                allowed.append(cfg)
        return allowed

    def adc_words(self):
        raw = (self.adc & 0xFFFF).astype("<u2").tobytes()
        size = 2 * SAMPLES_PER_WORD
        return [int.from_bytes(raw[size * w : size * (w + 1)], "little") for w in range(self.words)]


class ReadoutModel:
    """Expected results of a scenario, from the specification's rules."""

    def __init__(self, scenario, nco_state):
        self.sc = scenario
        self.nco_start = list(nco_state)
        self.stop_end = SAMPLES_PER_WORD * scenario.stop_word + 7
        count = SAMPLES_PER_WORD * scenario.words
        self.x = scenario.adc.astype(np.float64).copy()
        for word in scenario.gaps:
            self.x[SAMPLES_PER_WORD * word : SAMPLES_PER_WORD * (word + 1)] = 0.0
        self.cos = []
        self.sin = []
        self.nco_end = []
        samples = np.arange(count)
        for tone in range(scenario.tones):
            freq = np.full(count, self.nco_start[tone][0], dtype=np.int64)
            phase = np.full(count, self.nco_start[tone][1], dtype=np.int64)
            for table, values in (
                (scenario.freq_cmds[tone], freq),
                (scenario.phase_cmds[tone], phase),
            ):
                for word in sorted(table):
                    if word <= scenario.stop_word:
                        offset, value = table[word]
                        values[SAMPLES_PER_WORD * word + offset :] = value
            c, s = dsp.nco_ideal(dsp.nco_phase(samples, freq, phase))
            self.cos.append(c)
            self.sin.append(s)
            self.nco_end.append((int(freq[-1]), int(phase[-1])))
        self.results = []
        self.truncations = [0] * scenario.tones
        for tone in range(scenario.tones):
            self._windows(tone)

    def _windows(self, tone):
        table = self.sc.windows[tone]
        starts = [
            (SAMPLES_PER_WORD * word + offset, length)
            for word, (offset, length) in sorted(table.items())
            if word <= self.sc.stop_word
        ]
        for index, (start, length) in enumerate(starts):
            end = start + length - 1
            truncated = aborted = False
            if index + 1 < len(starts) and starts[index + 1][0] <= end:
                end = starts[index + 1][0] - 1
                truncated = True
            if end == self.stop_end and not truncated:
                raise AssertionError(
                    f"{self.sc.name}: window at {start} ends on the stop word's last sample, "
                    "which the specification leaves open"
                )
            if end > self.stop_end:
                end = self.stop_end
                aborted = True
            if truncated:
                self.truncations[tone] += 1
            i_sum, q_sum = dsp.integrate_ideal(
                self.x[start : end + 1],
                self.cos[tone][start : end + 1],
                self.sin[tone][start : end + 1],
            )
            close_word = end // SAMPLES_PER_WORD
            self.results.append(
                {
                    "tone": tone,
                    "seq": index & 0xFFFF,
                    "start": start,
                    "end": end,
                    "length": end - start + 1,
                    "word": close_word & TAG_MASK,
                    "offset": end % SAMPLES_PER_WORD,
                    "truncated": int(truncated),
                    "aborted": int(aborted),
                    "i": i_sum,
                    "q": q_sum,
                    "cycle": close_word + RESULT_LATENCY,
                    "cfgs": self.sc.allowed_cfgs(tone, close_word),
                }
            )


class ReadoutBench:
    """Drives etq_readout_line as the timebase, sequencer and ADC do."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.tones = tones()
        self.nco_state = [(0, 0)] * self.tones
        self.worst_fraction = 0.0
        self.results_checked = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())

    def _idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_start.value = 0
        dut.i_stop.value = 0
        dut.i_adc_tdata.value = 0
        dut.i_adc_tvalid.value = 1
        dut.i_window_cmd.value = 0
        dut.i_freq_cmd.value = 0
        dut.i_phase_cmd.value = 0

    async def reset(self):
        dut = self.dut
        self._idle_inputs()
        dut.i_disc_cfg.value = 0
        dut.i_rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.nco_state = [(0, 0)] * self.tones
        await self.idle(IDLE_CYCLES)

    async def idle(self, cycles, gap_cycles=0):
        """Idle cycles, the first gap_cycles with ADC valid low."""
        stray = []
        for index in range(cycles):
            await RisingEdge(self.dut.i_clk)
            self._idle_inputs()
            self.dut.i_adc_tvalid.value = int(index >= gap_cycles)
            await ReadOnly()
            if index == 0:
                continue
            results, overlap, gap, ready = self._sample()
            if results or overlap or gap:
                stray.append((index, results, overlap, gap))
            assert ready == 1, f"{self.name}: o_adc_tready low in an idle cycle"
        assert not stray, f"{self.name}: outputs while idle: {stray[:4]}"

    def _sample(self):
        """Valid results, overlap and gap pulses and ready of this cycle."""
        dut = self.dut
        results = []
        try:
            packed = dut.o_result.value.to_unsigned()
            width = RESULT_W
            for element in range(self.tones * LANES):
                value = (packed >> (width * element)) & ((1 << width) - 1)
                if value >> 143:
                    results.append((element // LANES, element % LANES, unpack_result(value)))
        except ValueError:
            text = str(dut.o_result.value)
            total = len(text)
            for element in range(self.tones * LANES):
                low = RESULT_W * element
                bits = text[total - low - RESULT_W : total - low]
                if bits[0] not in "01":
                    raise AssertionError(f"{self.name}: result valid bit unknown ({bits[0]})")
                if bits[0] == "1":
                    if any(b not in "01" for b in bits):
                        raise AssertionError(f"{self.name}: valid result with unknown bits {bits}")
                    results.append((element // LANES, element % LANES, unpack_result(int(bits, 2))))
        try:
            overlap = as_int(dut.o_overlap)
            gap = as_int(dut.o_adc_gap)
            ready = as_int(dut.o_adc_tready)
        except ValueError as error:
            raise AssertionError(f"{self.name}: unknown control output: {error}") from error
        return results, overlap, gap, ready

    async def run(self, sc, idle_after=6):
        """Drive one run with its drain, then check it against the model."""
        dut = self.dut
        model = ReadoutModel(sc, self.nco_state)
        adc = sc.adc_words()
        stop = sc.stop_word
        observed = []
        overlaps = [[] for _ in range(sc.tones)]
        gaps = []
        print(
            f"{self.name}: run of {sc.words} words, stop word {stop}, "
            f"{len(model.results)} results expected"
        )
        for word in range(stop + 1 + DRAIN_CYCLES):
            await RisingEdge(dut.i_clk)
            running = word <= stop
            dut.i_word.value = word
            dut.i_running.value = int(running)
            dut.i_start.value = int(word == 0)
            dut.i_stop.value = int(word == stop)
            dut.i_adc_tdata.value = adc[word] if running else 0
            dut.i_adc_tvalid.value = int(not (running and word in sc.gaps))
            window = freq = phase = cfg = 0
            target = word + CMD_LEAD
            for tone in range(sc.tones):
                shift = CMD_W * tone
                if word < stop:
                    for table, name in (
                        (sc.windows[tone], "window"),
                        (sc.freq_cmds[tone], "freq"),
                        (sc.phase_cmds[tone], "phase"),
                    ):
                        if target in table:
                            offset, arg = table[target]
                            if name == "window":
                                arg = arg - 1
                                window |= pack_cmd(target, offset, arg) << shift
                            elif name == "freq":
                                freq |= pack_cmd(target, offset, arg) << shift
                            else:
                                phase |= pack_cmd(target, offset, arg) << shift
                cfg |= sc.cfg_at(tone, word).pack() << (CFG_W * tone)
            dut.i_window_cmd.value = window
            dut.i_freq_cmd.value = freq
            dut.i_phase_cmd.value = phase
            dut.i_disc_cfg.value = cfg
            await ReadOnly()
            results, overlap, gap, ready = self._sample()
            if running and word > 0:
                assert ready == 1, f"{self.name}: o_adc_tready low in cycle W={word}"
            for tone, lane, fields in results:
                observed.append((word, tone, lane, fields))
            for tone in range(sc.tones):
                if (overlap >> tone) & 1:
                    overlaps[tone].append(word)
            if gap:
                gaps.append(word)
            if word and word % 2048 == 0:
                print(f"{self.name}: cycle W={word}, {len(observed)} results so far")
        await self.idle(idle_after)
        self.nco_state = model.nco_end
        self.check(sc, model, observed, overlaps, gaps)
        return model, observed

    def check(self, sc, model, observed, overlaps, gaps):
        errors = []
        expected = {}
        for result in model.results:
            expected.setdefault((result["tone"], result["cycle"]), []).append(result)
        seen = {}
        for cycle, tone, lane, fields in observed:
            seen.setdefault((tone, cycle), []).append((lane, fields))
        worst = 0.0
        for key in sorted(set(expected) | set(seen)):
            tone, cycle = key
            want = sorted(expected.get(key, []), key=lambda r: r["offset"])
            got = sorted(seen.get(key, []), key=lambda g: g[1]["offset"])
            if len(want) != len(got):
                errors.append(
                    f"tone {tone} cycle W={cycle}: expected {len(want)} results "
                    f"{[(r['seq'], r['offset']) for r in want]}, seen {len(got)} "
                    f"{[(f['seq'], f['word'], f['offset'], l) for l, f in got]}"
                )
                continue
            for result, (lane, fields) in zip(want, got):
                label = f"tone {tone} seq {result['seq']} lane {lane} close {result['end']}"
                for name in ("word", "offset", "seq", "truncated", "aborted"):
                    if fields[name] != result[name]:
                        errors.append(f"{label}: {name} {fields[name]} expected {result[name]}")
                tolerance = dsp.integral_tolerance(result["length"])
                for name in ("i", "q"):
                    error = abs(fields[name] - result[name])
                    fraction = error / (result["length"] * FULL_SCALE_PER_SAMPLE)
                    worst = max(worst, fraction)
                    if error > tolerance:
                        errors.append(
                            f"{label}: {name.upper()} {fields[name]} expected {result[name]:.1f} "
                            f"error {error:.0f} over the tolerance {tolerance}"
                        )
                verdicts = [cfg.judge(fields["i"], fields["q"]) for cfg in result["cfgs"]]
                if (bool(fields["state"]), bool(fields["leak"])) not in verdicts:
                    errors.append(
                        f"{label}: state {fields['state']} leak {fields['leak']}, "
                        f"expected one of {verdicts} for I {fields['i']} Q {fields['q']}"
                    )
                self.results_checked += 1
        for tone in range(sc.tones):
            if len(overlaps[tone]) != model.truncations[tone]:
                errors.append(
                    f"tone {tone}: {len(overlaps[tone])} overlap pulses in cycles "
                    f"{overlaps[tone][:8]}, expected {model.truncations[tone]}"
                )
        running_gaps = len([w for w in sc.gaps if w <= sc.stop_word])
        if len(gaps) != running_gaps:
            errors.append(
                f"{len(gaps)} ADC gap pulses in cycles {gaps[:8]}, expected {running_gaps}"
            )
        self.worst_fraction = max(self.worst_fraction, worst)
        print(
            f"{self.name}: {len(observed)} results seen, {len(model.results)} expected, "
            f"worst I/Q error {worst:.3e} of full scale (limit {2.0**-14:.3e}), "
            f"overlap pulses {[len(o) for o in overlaps]}, gap pulses {len(gaps)}"
        )
        for line in errors[:25]:
            print(f"{self.name}: MISMATCH {line}")
        assert not errors, f"{self.name}: {len(errors)} mismatches"


def random_adc(rng, count):
    """Uniform full-range samples."""
    return rng.integers(-32768, 32768, size=count, dtype=np.int64)


def sine_adc(count, freq, phase, amplitude=32767.0, noise=None):
    """A tone at frequency word freq, rounded to samples."""
    n = np.arange(count)
    angle = 2.0 * math.pi * dsp.nco_phase(n, freq, phase).astype(np.float64) / 2**32
    values = amplitude * np.cos(angle)
    if noise is not None:
        values = values + noise
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


async def watchdog(clock, limit, name):
    """Fail the test when it runs past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def guarded(dut, body, limit, name):
    """Run a test body under a cycle watchdog."""
    main = cocotb.start_soon(body)
    dog = cocotb.start_soon(watchdog(dut.i_clk, limit, name))
    await First(main, dog)
    if not main.done():
        main.cancel()
        dog.result()
    dog.cancel()
    main.result()
