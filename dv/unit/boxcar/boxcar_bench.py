"""Boxcar stimulus plan and the packing of its ports."""

import random

import numpy as np

from boxcar_ref import (
    CMD_LEAD,
    LEAD,
    MAX_LENGTH,
    PRODUCT_LIMIT,
    SAMPLES_PER_WORD,
    TAG_W,
    WORD_COUNT_W,
    Close,
    Run,
)

RESET_CYCLES = 4
RESULT_W = 144
PRODUCT_W = 32
LEN_W = 16
TAG_MASK = (1 << TAG_W) - 1
WORD_MASK = (1 << WORD_COUNT_W) - 1
ACC_MASK = (1 << 48) - 1


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def pack_window_cmd(word, starts):
    """etq_window_cmd_t: start bits, word tag, then len_m1 of offset 7 down to 0."""
    start_bits = 0
    lengths = 0
    for offset, length in starts.items():
        start_bits |= 1 << offset
        lengths |= (length - 1) << (LEN_W * offset)
    return (start_bits << (TAG_W + LEN_W * SAMPLES_PER_WORD)) | (
        (word & TAG_MASK) << (LEN_W * SAMPLES_PER_WORD)) | lengths


def pack_products(values):
    packed = 0
    for sample, value in enumerate(values):
        packed |= (int(value) & 0xFFFFFFFF) << (PRODUCT_W * sample)
    return packed


def read_close(handle, cycle):
    """The valid entries of o_close, by offset. Fields of invalid entries may be unknown."""
    bits = str(handle.value)
    assert len(bits) == RESULT_W * SAMPLES_PER_WORD, f"o_close has {len(bits)} bits"
    entries = {}
    for offset in range(SAMPLES_PER_WORD):
        text = bits[len(bits) - RESULT_W * (offset + 1):len(bits) - RESULT_W * offset]
        if text[0] == "0":
            continue
        if any(bit not in "01" for bit in text):
            raise AssertionError(f"unknown bits in o_close entry {offset} in cycle {cycle}: {text}")
        field = int(text, 2)
        entries[offset] = {
            "word": field >> 119 & TAG_MASK,
            "offset": field >> 116 & 7,
            "close": Close(
                seq=field >> 100 & 0xFFFF,
                truncated=bool(field >> 99 & 1),
                aborted=bool(field >> 98 & 1),
                i=signed(field >> 48 & ACC_MASK, 48),
                q=signed(field & ACC_MASK, 48),
            ),
            "state": field >> 97 & 1,
            "leak": field >> 96 & 1,
        }
    return entries


def read_unsigned(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned()
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


class Plan:
    """Cycle-by-cycle stimulus: idle stretches and runs from START to the end of the drain."""

    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.length = 0
        self.runs = []
        self.resets = []

    def reseed(self, seed):
        """Draw what follows from a fresh pair of generators."""
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)

    def idle(self, cycles):
        self.length += cycles

    def run(self, starts, stop_word, products=None, reset_word=None):
        """Add a run. starts maps a start sample to a window length; products gives (I, Q).

        With reset_word, a reset of RESET_CYCLES cycles starts in the cycle of that word and
        ends the run instead of STOP. stop_word then only sizes the products.
        """
        samples = SAMPLES_PER_WORD * max(stop_word + 1, 0)
        if products is None:
            prod_i = self.np_rng.integers(-PRODUCT_LIMIT, PRODUCT_LIMIT + 1, samples)
            prod_q = self.np_rng.integers(-PRODUCT_LIMIT, PRODUCT_LIMIT + 1, samples)
        else:
            prod_i, prod_q = products(samples)
        run = Run(dict(starts), stop_word, np.asarray(prod_i, dtype=np.int64),
                  np.asarray(prod_q, dtype=np.int64), first_cycle=self.length)
        if reset_word is not None:
            assert reset_word < stop_word
            run.reset_cycle = run.cycle(reset_word)
            self.resets.append((run.reset_cycle, RESET_CYCLES))
        for sample, length in run.starts.items():
            assert sample >= 0 and 1 <= length <= MAX_LENGTH, (sample, length)
        assert np.all(np.abs(run.prod_i) <= PRODUCT_LIMIT)
        assert np.all(np.abs(run.prod_q) <= PRODUCT_LIMIT)
        self.runs.append(run)
        self.length = run.last_cycle + 1
        if reset_word is not None:
            self.length += RESET_CYCLES
        return run

    def in_reset(self, cycle):
        return any(first <= cycle < first + length for first, length in self.resets)

    def schedule(self):
        """Per cycle: (word, running, start, stop, command or None, run)."""
        cycles = [(0, False, False, False, None, None)] * self.length
        for run in self.runs:
            by_word = {}
            for sample, length in run.starts.items():
                by_word.setdefault(sample // SAMPLES_PER_WORD, {})[sample % SAMPLES_PER_WORD] = length
            for cycle in range(run.first_cycle, run.last_cycle + 1):
                word = cycle - run.first_cycle - LEAD
                running = cycle <= run.stop_cycle
                target = word + CMD_LEAD
                # Commands arrive while running and never in the stop cycle
                command = None
                if running and cycle < run.stop_cycle and target in by_word:
                    command = (target, by_word[target])
                cycles[cycle] = (word, running, cycle == run.first_cycle,
                                 cycle == run.stop_cycle, command, run)
        return cycles
