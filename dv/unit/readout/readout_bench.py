"""Readout line testbench harness."""

import math
import os
import random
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
WINDOW_CMD_W = 160
LEN_W = 16
CFG_W = 137
RESULT_W = 144
PREROLL = 16
WORD_MASK = (1 << 61) - 1

# A COMMIT accepted in cycle c reaches the live set in cycle c + 1. A result of close word W
# must use the old set when W <= c - 32 and the new one when W >= c + 16, so it is judged by a
# set in force in one cycle from W - 15 to W + 32.
RECORD_SET_FIRST = 1 - 16
RECORD_SET_LAST = 32


def tones():
    """TONES parameter of the build, given by the manifest."""
    return int(os.environ.get("READOUT_TONES", "2"))


def pack_cmd(word, offset, arg):
    """Pack a valid etq_cmd_t."""
    return (1 << 59) | ((word & TAG_MASK) << 35) | ((offset & 7) << 32) | (arg & 0xFFFFFFFF)


def pack_window_cmd(word, starts):
    """Pack an etq_window_cmd_t from {offset: length}."""
    start_bits = 0
    lengths = 0
    for offset, length in starts.items():
        start_bits |= 1 << offset
        lengths |= (length - 1) << (LEN_W * offset)
    return (start_bits << (24 + LEN_W * SAMPLES_PER_WORD)) | (
        (word & TAG_MASK) << (LEN_W * SAMPLES_PER_WORD)) | lengths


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
        word = start // SAMPLES_PER_WORD
        starts = self.windows[tone].get(word, {})
        if not starts:
            self._command_word(self.windows[tone], start, "WINDOW")
        offset = start % SAMPLES_PER_WORD
        assert offset not in starts, f"two WINDOW commands for sample {start}"
        starts[offset] = length
        self.windows[tone][word] = starts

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

    def allowed_cfgs(self, tone, close_word, first=-CMD_LEAD, last=CMD_LEAD):
        """Sets in force from first to last cycles around a close word."""
        allowed = []
        for word in range(close_word + first, close_word + last + 1):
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
            for word, group in sorted(table.items())
            if word <= self.sc.stop_word
            for offset, length in sorted(group.items())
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
                    "record_cfgs": self.sc.allowed_cfgs(
                        tone, close_word, RECORD_SET_FIRST, RECORD_SET_LAST
                    ),
                }
            )


def read_results(handle, count, name):
    """Valid etq_result_t elements of a packed array output, as (index, fields)."""
    text = str(handle.value)
    total = len(text)
    results = []
    for element in range(count):
        low = RESULT_W * element
        bits = text[total - low - RESULT_W : total - low]
        if bits[0] not in "01":
            raise AssertionError(f"{name}: result valid bit unknown ({bits[0]})")
        if bits[0] == "1":
            if any(b not in "01" for b in bits):
                raise AssertionError(f"{name}: valid result with unknown bits {bits}")
            results.append((element, unpack_result(int(bits, 2))))
    return results


class ReadoutBench:
    """Drives etq_readout_line as the timebase, sequencer and ADC do."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.tones = tones()
        self.nco_state = [(0, 0)] * self.tones
        self.worst_fraction = 0.0
        self.results_checked = 0
        self.records_checked = 0
        self.worst_record_delay = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())

    def _idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_preroll.value = 0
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
            fixed, records, overlap, gap, ready = self._sample()
            if fixed or records or overlap or gap:
                stray.append((index, fixed, records, overlap, gap))
            assert ready == 1, f"{self.name}: o_adc_tready low in an idle cycle"
        assert not stray, f"{self.name}: outputs while idle: {stray[:4]}"

    def _sample(self):
        """Fixed results, records, overlap and gap pulses and ready of this cycle."""
        dut = self.dut
        fixed = read_results(dut.o_fixed, self.tones, self.name)
        records = read_results(dut.o_record, self.tones, self.name)
        try:
            overlap = as_int(dut.o_overlap)
            gap = as_int(dut.o_adc_gap)
            ready = as_int(dut.o_adc_tready)
        except ValueError as error:
            raise AssertionError(f"{self.name}: unknown control output: {error}") from error
        return fixed, records, overlap, gap, ready

    async def run(self, sc, idle_after=6):
        """Drive one run with its pre-roll and drain, then check it against the model."""
        dut = self.dut
        model = ReadoutModel(sc, self.nco_state)
        adc = sc.adc_words()
        stop = sc.stop_word
        fixed_seen = []
        records_seen = []
        overlaps = [0] * sc.tones
        gaps = []
        junk = random.Random(sc.words)
        print(
            f"{self.name}: run of {sc.words} words after a pre-roll of {PREROLL}, "
            f"stop word {stop}, {len(model.results)} results expected"
        )
        for word in range(-PREROLL, stop + 1 + DRAIN_CYCLES):
            await RisingEdge(dut.i_clk)
            running = word <= stop
            preroll = word < 0
            dut.i_word.value = word & WORD_MASK
            dut.i_running.value = int(running)
            dut.i_preroll.value = int(preroll)
            dut.i_start.value = int(word == -PREROLL)
            dut.i_stop.value = int(word == stop)
            if preroll:
                # Words offered in the pre-roll are ignored and their gaps never counted
                dut.i_adc_tdata.value = junk.getrandbits(128)
                dut.i_adc_tvalid.value = junk.getrandbits(1)
            else:
                dut.i_adc_tdata.value = adc[word] if running else 0
                dut.i_adc_tvalid.value = int(not (running and word in sc.gaps))
            window = freq = phase = 0
            cfg = 0
            target = word + CMD_LEAD
            for tone in range(sc.tones):
                shift = CMD_W * tone
                if word < stop:
                    if target in sc.windows[tone]:
                        window |= pack_window_cmd(target, sc.windows[tone][target]) << (
                            WINDOW_CMD_W * tone
                        )
                    for table, name in ((sc.freq_cmds[tone], "freq"), (sc.phase_cmds[tone], "phase")):
                        if target in table:
                            offset, arg = table[target]
                            if name == "freq":
                                freq |= pack_cmd(target, offset, arg) << shift
                            else:
                                phase |= pack_cmd(target, offset, arg) << shift
                cfg |= sc.cfg_at(tone, max(word, 0)).pack() << (CFG_W * tone)
            dut.i_window_cmd.value = window
            dut.i_freq_cmd.value = freq
            dut.i_phase_cmd.value = phase
            dut.i_disc_cfg.value = cfg
            await ReadOnly()
            fixed, records, overlap, gap, ready = self._sample()
            if running and word > -PREROLL:
                assert ready == 1, f"{self.name}: o_adc_tready low in cycle W={word}"
            for tone, fields in fixed:
                fixed_seen.append((word, tone, fields))
            for tone, fields in records:
                records_seen.append((word, tone, fields))
            for tone in range(sc.tones):
                overlaps[tone] += bin((overlap >> (SAMPLES_PER_WORD * tone)) & 0xFF).count("1")
            if gap:
                gaps.append(word)
            if word > 0 and word % 2048 == 0:
                print(f"{self.name}: cycle W={word}, {len(records_seen)} records so far")
        await self.idle(idle_after)
        self.nco_state = model.nco_end
        self.check(sc, model, fixed_seen, records_seen, overlaps, gaps)
        return model, records_seen

    def _check_sums(self, label, fields, result, errors):
        """Fields and I/Q of one observed result against its expected window."""
        for name in ("word", "offset", "seq", "truncated", "aborted"):
            if fields[name] != result[name]:
                errors.append(f"{label}: {name} {fields[name]} expected {result[name]}")
        tolerance = dsp.integral_tolerance(result["length"])
        worst = 0.0
        for name in ("i", "q"):
            error = abs(fields[name] - result[name])
            worst = max(worst, error / (result["length"] * FULL_SCALE_PER_SAMPLE))
            if error > tolerance:
                errors.append(
                    f"{label}: {name.upper()} {fields[name]} expected {result[name]:.1f} "
                    f"error {error:.0f} over the tolerance {tolerance}"
                )
        return worst

    def check(self, sc, model, fixed_seen, records_seen, overlaps, gaps):
        errors = []
        worst = 0.0
        # Fixed path: the last close of each tone and word, RESULT_LATENCY after the word
        last_close = {}
        for result in model.results:
            key = (result["tone"], result["cycle"])
            if key not in last_close or result["offset"] > last_close[key]["offset"]:
                last_close[key] = result
        seen = {}
        for cycle, tone, fields in fixed_seen:
            seen.setdefault((tone, cycle), []).append(fields)
        fixed_bits = {}
        for key in sorted(set(last_close) | set(seen)):
            tone, cycle = key
            got = seen.get(key, [])
            if key not in last_close or len(got) != 1:
                errors.append(f"tone {tone} cycle W={cycle}: {len(got)} fixed results, expected "
                              f"{int(key in last_close)}")
                continue
            result = last_close[key]
            fields = got[0]
            label = f"tone {tone} seq {result['seq']} fixed close {result['end']}"
            worst = max(worst, self._check_sums(label, fields, result, errors))
            verdicts = [cfg.judge(fields["i"], fields["q"]) for cfg in result["cfgs"]]
            bits = (bool(fields["state"]), bool(fields["leak"]))
            if bits not in verdicts:
                errors.append(f"{label}: state/leak {bits}, expected one of {verdicts} "
                              f"for I {fields['i']} Q {fields['q']}")
            fixed_bits[(tone, result["seq"])] = bits
            self.results_checked += 1
        # Records: every window once per tone, in window order
        for tone in range(sc.tones):
            want = [r for r in model.results if r["tone"] == tone]
            got = [(cycle, fields) for cycle, t, fields in records_seen if t == tone]
            if len(got) != len(want):
                errors.append(f"tone {tone}: {len(got)} records, expected {len(want)}")
            for (cycle, fields), result in zip(got, want):
                label = f"tone {tone} seq {result['seq']} record close {result['end']}"
                worst = max(worst, self._check_sums(label, fields, result, errors))
                verdicts = [cfg.judge(fields["i"], fields["q"]) for cfg in result["record_cfgs"]]
                bits = (bool(fields["state"]), bool(fields["leak"]))
                if bits not in verdicts:
                    errors.append(f"{label}: state/leak {bits}, expected one of {verdicts}")
                marked = fixed_bits.get((tone, result["seq"]))
                if marked is not None and bits != marked:
                    errors.append(f"{label}: last close carries {bits}, fixed path gave {marked}")
                self.worst_record_delay = max(self.worst_record_delay, cycle - result["end"] // 8)
                self.records_checked += 1
        for tone in range(sc.tones):
            if overlaps[tone] != model.truncations[tone]:
                errors.append(
                    f"tone {tone}: {overlaps[tone]} overlap bits, expected {model.truncations[tone]}"
                )
        running_gaps = len([w for w in sc.gaps if w <= sc.stop_word])
        if len(gaps) != running_gaps:
            errors.append(
                f"{len(gaps)} ADC gap pulses in cycles {gaps[:8]}, expected {running_gaps}"
            )
        self.worst_fraction = max(self.worst_fraction, worst)
        print(
            f"{self.name}: {len(fixed_seen)} fixed results and {len(records_seen)} records seen, "
            f"{len(model.results)} windows expected, worst I/Q error {worst:.3e} of full scale "
            f"(limit {2.0**-14:.3e}), overlap bits {overlaps}, gap pulses {len(gaps)}, "
            f"longest close word to record {self.worst_record_delay} cycles"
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
