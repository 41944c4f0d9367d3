"""Sequencer testbench harness: drives a schedule and checks every output cycle."""

import os
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from seq_ref import TAG_MASK, run_reference

RESET_CYCLES = 4
CMD_W = 60
WAIT_W = 72
WINDOW_W = 160
OUTCOME_W = 3


def build():
    """Tone and channel counts of the build, given by the manifest."""
    return int(os.environ.get("SEQ_TONES", "4")), int(os.environ.get("SEQ_DRIVE", "4"))


def read(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_cmd(value):
    """valid, word tag, offset, argument of an etq_cmd_t."""
    return field(value, 59, 1), field(value, 35, 24), field(value, 32, 3), field(value, 0, 32)


def decode_wait(value):
    return (field(value, 71, 1), field(value, 47, 24), field(value, 44, 3),
            (field(value, 28, 16), field(value, 22, 6), field(value, 16, 6), field(value, 0, 16)))


def decode_window(value):
    """start bits, word tag and lengths minus one of an etq_window_cmd_t."""
    return (field(value, 152, 8), field(value, 128, 24),
            [field(value, 16 * offset, 16) for offset in range(8)])


def expected_payload(command):
    instr = command.instr
    if command.kind == "window":
        return instr.arg & 0xFFFF
    if command.kind == "wait":
        arg = instr.arg
        return (instr.tone_mask & 0xFFFF, arg & 0x3F, (arg >> 8) & 0x3F, (arg >> 16) & 0xFFFF)
    return instr.arg & 0xFFFFFFFF


class SequencerBench:
    """Runs etq_timebase and etq_sequencer through a schedule and compares with the reference."""

    def __init__(self, dut):
        self.dut = dut
        self.n_tones, self.n_drive = build()
        self.n_queues = self.n_tones + self.n_drive
        dut.i_rst_n.value = 0
        self._quiet()
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))

    def _quiet(self):
        dut = self.dut
        dut.i_start.value = 0
        dut.i_stop.value = 0
        dut.i_push_valid.value = 0
        dut.i_push_queue.value = 0
        dut.i_push_instr.value = 0
        dut.i_clear.value = 0
        dut.i_outcome.value = 0

    async def run(self, schedule, cycles, name):
        """Drive the schedule for cycles cycles after reset and check every output."""
        dut = self.dut
        dut._log.info("%s: %d cycles, %d pushes", name, cycles, len(schedule.pushes))
        dut.i_rst_n.value = 0
        self._quiet()
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.i_clk)
        tb_ref, queues = run_reference(schedule, self.n_tones, self.n_drive, cycles)

        seen_tb = []
        seen_cmds = []
        seen_late = []
        seen_illegal = []
        for cycle in range(cycles):
            await RisingEdge(dut.i_clk)
            dut.i_rst_n.value = 1
            self._drive(schedule, cycle)
            await ReadOnly()
            seen_tb.append(self._sample_timebase(cycle))
            seen_cmds += self._sample_commands(cycle)
            late = read(dut.o_late, "o_late", cycle)
            illegal = read(dut.o_illegal, "o_illegal", cycle)
            seen_late += [(cycle, q) for q in range(self.n_queues) if late >> q & 1]
            seen_illegal += [(cycle, q) for q in range(self.n_queues) if illegal >> q & 1]
            if cycle and cycle % 2000 == 0:
                dut._log.info("%s: cycle %d", name, cycle)
        await RisingEdge(dut.i_clk)
        self._quiet()

        self._check_timebase(name, tb_ref, seen_tb)
        expected_cmds = []
        expected_late = []
        expected_illegal = []
        for ref in queues:
            for command in ref.commands:
                expected_cmds.append((command.cycle, ref.queue, command.kind,
                                      command.word & TAG_MASK, command.offset,
                                      expected_payload(command)))
            expected_late += [(cycle, ref.queue) for cycle in ref.late_cycles if cycle < cycles]
            expected_illegal += [(cycle, ref.queue) for cycle in ref.illegal_cycles
                                 if cycle < cycles]
        compare(name, "commands", expected_cmds, seen_cmds)
        compare(name, "LATE events", expected_late, seen_late)
        compare(name, "ILLEGAL events", expected_illegal, seen_illegal)
        dut._log.info("%s: %d commands, %d LATE, %d ILLEGAL, all as the reference", name,
                      len(seen_cmds), len(seen_late), len(seen_illegal))
        return tb_ref, queues

    def _drive(self, schedule, cycle):
        dut = self.dut
        dut.i_start.value = int(cycle in schedule.starts)
        dut.i_stop.value = int(cycle in schedule.stops)
        if cycle in schedule.pushes:
            queue, instr = schedule.pushes[cycle]
            dut.i_push_valid.value = 1
            dut.i_push_queue.value = queue
            dut.i_push_instr.value = instr.pack()
        else:
            dut.i_push_valid.value = 0
        outcome = 0
        for channel, (taken, timed_out) in schedule.outcomes.get(cycle, {}).items():
            outcome |= (4 | int(taken) << 1 | int(timed_out)) << (OUTCOME_W * channel)
        dut.i_outcome.value = outcome

    def _sample_timebase(self, cycle):
        dut = self.dut
        return (read(dut.o_word, "o_word", cycle), read(dut.o_running, "o_running", cycle),
                read(dut.o_start, "o_start", cycle), read(dut.o_preroll, "o_preroll", cycle),
                read(dut.o_stop, "o_stop", cycle), read(dut.o_stopping, "o_stopping", cycle),
                read(dut.o_idle, "o_idle", cycle),
                read(dut.o_start_held, "o_start_held", cycle))

    def _sample_commands(self, cycle):
        dut = self.dut
        seen = []
        windows = read(dut.o_window_cmd, "o_window_cmd", cycle)
        buses = [("freq", dut.o_tone_freq_cmd, 0, self.n_tones),
                 ("phase", dut.o_tone_phase_cmd, 0, self.n_tones),
                 ("play", dut.o_play_cmd, self.n_tones, self.n_drive),
                 ("freq", dut.o_drive_freq_cmd, self.n_tones, self.n_drive),
                 ("phase", dut.o_drive_phase_cmd, self.n_tones, self.n_drive)]
        for tone in range(self.n_tones):
            starts, word, lengths = decode_window(field(windows, WINDOW_W * tone, WINDOW_W))
            for offset in range(8):
                if starts >> offset & 1:
                    seen.append((cycle, tone, "window", word, offset, lengths[offset]))
        for kind, handle, first, count in buses:
            value = read(handle, kind, cycle)
            for index in range(count):
                valid, word, offset, arg = decode_cmd(field(value, CMD_W * index, CMD_W))
                if valid:
                    seen.append((cycle, first + index, kind, word, offset, arg))
        waits = read(dut.o_wait_cmd, "o_wait_cmd", cycle)
        for channel in range(self.n_drive):
            valid, word, offset, payload = decode_wait(field(waits, WAIT_W * channel, WAIT_W))
            if valid:
                seen.append((cycle, self.n_tones + channel, "wait", word, offset, payload))
        return seen

    def _check_timebase(self, name, tb_ref, seen):
        names = ("word", "running", "start", "preroll", "stop", "stopping", "idle", "start_held")
        errors = []
        for cycle, (ref, got) in enumerate(zip(tb_ref, seen)):
            want = (ref.word, int(ref.running), int(ref.start), int(ref.preroll), int(ref.stop),
                    int(ref.stopping), int(ref.idle), int(ref.start_held))
            for label, a, b in zip(names, want, got):
                if a != b:
                    errors.append(f"cycle {cycle}: {label} expected {a:#x}, seen {b:#x}")
        assert not errors, f"{name}: timebase differs in {len(errors)} places: " + "; ".join(
            errors[:8])


def compare(name, what, expected, seen):
    want = Counter(expected)
    got = Counter(seen)
    missing = sorted((want - got).elements())
    extra = sorted((got - want).elements())
    assert not missing and not extra, (
        f"{name}: {what} differ; expected but not seen {missing[:6]}"
        f"{' ...' if len(missing) > 6 else ''}; seen but not expected {extra[:6]}"
        f"{' ...' if len(extra) > 6 else ''}")
