"""Readout line scenarios and port packing."""

import math
import os
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import First, RisingEdge

from model import dsp
from readout_ref import CMD_LEAD, SAMPLES_PER_WORD, TAG_MASK

FIRST_GOOD_WORD = 16
DRAIN_CYCLES = 64
IDLE_CYCLES = 20
FULL_SCALE_PER_SAMPLE = 1 << 30

CMD_W = 60
WINDOW_CMD_W = 160
LEN_W = 16
CFG_W = 137
RESULT_W = 144
PREROLL = 16
WORD_MASK = (1 << 61) - 1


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
