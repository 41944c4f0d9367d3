"""Branch unit port packing and test helpers."""

import os

from cocotb.triggers import RisingEdge, select

from branch_ref import MAX_DRIVE, TABLE_ENTRIES, TAG_MASK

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


async def watchdog(clock, limit, name):
    """Fail the test when it runs past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def guarded(dut, body, limit, name):
    """Run a test body under a cycle watchdog."""
    await select(body, watchdog(dut.i_clk, limit, name))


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

