"""Result stream packing."""

import os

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
