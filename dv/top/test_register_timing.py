"""Register write timing at the minimum spacing."""

from dataclasses import dataclass

import cocotb
import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from model.block import BlockModel
from model.player import BankHold
from model.readback import ReadModel, register_name
from model.readout import outcome_options
from model.registers import DISC_FIELDS, TBL_FIELDS, WAVE_FIELDS, DiscSettings, Entry
from model.script import Script
from model.stimulus import AdcStimulus
from test_control_lib import (BUILD, check_all, envelope_writes, push_instr, read_many, rng_for, smooth_envelope,
                              write_many)
from test_envelope_access import ENV_WAIT, READ_LAST, Groups, ResponseWatch, finish, hold_run, offer_read, offer_write
from test_feedback_lib import DesignError
from test_table_commit import dac_agrees, dac_agrees_models
from windows_lib import noise

LAST_TONE = BUILD.n_tones - 1
LAST_CHANNEL = BUILD.n_drive - 1

# Driven on the address and data lines once a handshake is done. A write that acts
# after its acceptance must act on its own copy, never on these.
IDLE_ADDR = 0x7FFF0
IDLE_DATA = 0xA5C35A3C

# Cycles between accepted writes at the port's fastest rate
WRITE_SPACING = 2


def drive_queue(channel):
    return rm.DRIVE_QUEUE_FIRST + channel


def scramble_write_lines(dut):
    """Change AWADDR and WDATA while their valids are low, which the block must ignore."""
    dut.i_s_axil_awaddr.value = IDLE_ADDR
    dut.i_s_axil_wdata.value = IDLE_DATA


def scramble_read_lines(dut):
    dut.i_s_axil_araddr.value = IDLE_ADDR


async def timed_write(env, cycle, addr, data):
    """One write on the pins, accepted in `cycle`."""
    accepted = await offer_write(env, cycle, addr, data)
    scramble_write_lines(env.dut)
    assert accepted == cycle, f"write {addr:#07x} accepted in cycle {accepted}, offered for cycle {cycle}"
    return accepted


async def timed_read(env, cycle, addr):
    """One read on the pins whose AR handshake completes in `cycle`."""
    first = await offer_read(env, cycle, addr)
    scramble_read_lines(env.dut)
    assert first == cycle, f"read {addr:#07x} accepted in cycle {first}, offered for cycle {cycle}"
    return first


async def timed_burst(env, first, writes):
    """Writes at the fastest rate, the first accepted in cycle `first`."""
    await env.to_edge(first - 1)
    accepted = await env.write_burst(writes)
    scramble_write_lines(env.dut)
    planned = [first + WRITE_SPACING * k for k in range(len(writes))]
    assert accepted == planned, f"burst accepted in cycles {accepted}, planned {planned}"
    return accepted


async def settle(env, cycles=4):
    """Let the responses of pin accesses arrive and drop them from the master's queues."""
    await env.cycles(cycles)
    env.axil.write_if.b_channel.clear()
    env.axil.read_if.r_channel.clear()


def read_of(env, first, addr):
    """The read whose AR handshake was in `first`."""
    found = [r for r in env.reads if r[0] == first and r[2] == addr]
    assert len(found) == 1, f"{len(found)} reads of {addr:#07x} with AR in cycle {first}"
    return found[0]


async def conclude(env, name, failures, what):
    """Log each failure, run the full port check, then fail on any failure."""
    for failure in failures:
        env.log.error(failure)
    await check_all(env, name)
    assert not failures, f"{len(failures)} {what}"


def run_cycles(prediction, run_index):
    run = prediction.runs[run_index]
    last = run.stop_cycle if run.stop_cycle is not None else prediction.horizon
    return range(run.first, last + 1)


# Waveform table writes around the start decode

WAVE_OLD = (0, 16)
WAVE_NEW = (2, 24)
WRITE_LEADS = range(rm.WAVE_WRITE_USED - 3, rm.WAVE_WRITE_USED + 3)
WAVE_FIRST_WORD = 40
WAVE_SPACING = 16
WAVE_ENVELOPE = 64


@dataclass
class WaveCase:
    channel: int
    wave: int
    lead: int
    word: int
    offset: int
    first_cycle: int = 0
    write_cycle: int = 0
    expected: str = ""
    seen: str = ""

    @property
    def sample(self):
        return 8 * self.word + self.offset

    def describe(self):
        return (f"channel {self.channel} waveform {self.wave}: write in cycle {self.write_cycle}, first word"
                f" {self.word} in cycle {self.first_cycle} (c + {self.lead}), offset {self.offset}")


def moved_waves(writes, cases, lead):
    """The port's writes with every timed waveform write given to the model `lead` cycles
    before its pulse's first word."""
    timed = {(c.write_cycle, rm.wave_addr(c.channel, c.wave)): c for c in cases}
    result = []
    for cycle, addr, data in writes:
        case = timed.get((cycle, addr))
        result.append((case.first_cycle - lead if case else cycle, addr, data))
    return result


class WaveformWriteTimingSequence(TopSequence):
    async def body(self):
        rng = rng_for(81)
        env = self.bench()
        await env.start()
        cases = []
        for channel, offset, shift in ((0, 0, 0), (LAST_CHANNEL, 5, WAVE_SPACING // 2)):
            for wave, lead in enumerate(WRITE_LEADS):
                cases.append(WaveCase(channel, wave, lead, WAVE_FIRST_WORD + WAVE_SPACING * wave + shift, offset))
        failures = []

        async def steps():
            # Load envelopes, old entries and one PLAY per case
            writes = []
            for channel in sorted({c.channel for c in cases}):
                mine = [c for c in cases if c.channel == channel]
                queue = drive_queue(channel)
                writes += envelope_writes(channel, smooth_envelope(rng, WAVE_ENVELOPE))
                writes += [(rm.wave_addr(channel, c.wave), rm.wave_word(*WAVE_OLD)) for c in mine]
                writes += push_instr(queue, rm.set_freq(0, rm.freq_word(0.03 + 0.01 * channel)))
                writes += push_instr(queue, rm.set_phase(0, (2 * channel + 1) << 28))
                for case in mine:
                    writes += push_instr(queue, rm.play(case.sample, case.wave))
            await write_many(env, writes)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]

            # Rewrite each entry c + lead cycles before its pulse's first word
            for case in cases:
                case.first_cycle = run.cycle_of_word(case.word)
                case.write_cycle = case.first_cycle - case.lead
            for case in sorted(cases, key=lambda c: c.write_cycle):
                await timed_write(env, case.write_cycle, rm.wave_addr(case.channel, case.wave),
                                  rm.wave_word(*WAVE_NEW))
                await settle(env, 2)
            env.log.info(f"{len(cases)} waveform writes accepted {min(WRITE_LEADS)} to {max(WRITE_LEADS)} cycles"
                         f" before the first words of their pulses")
            await env.until_word(max(c.word for c in cases) + 8)

            # Tell the old entry from the new one on the DAC
            horizon = env.cycle
            prediction = env.model().predict()
            seen_new = BlockModel(BUILD, moved_waves(env.writes, cases, rm.WAVE_WRITE_USED), env.adc,
                                  horizon).predict()
            seen_old = BlockModel(BUILD, moved_waves(env.writes, cases, rm.WAVE_WRITE_USED - 1), env.adc,
                                  horizon).predict()
            for case in cases:
                cycles = range(case.first_cycle - 1, case.first_cycle + 5)
                if dac_agrees_models(seen_new, seen_old, [case.channel], cycles):
                    raise DesignError(f"{case.describe()}: the old and new entries give the same DAC words")
                start = next(s for s in prediction.players[(0, case.channel)].starts if s.sample == case.sample)
                entry = (start.wave_start, start.length)
                case.expected = {WAVE_OLD: "old", WAVE_NEW: "new"}.get(entry, f"{entry}")
                shows = [name for name, alternative in (("old", seen_old), ("new", seen_new))
                         if dac_agrees(env, alternative, [case.channel], cycles)]
                case.seen = shows[0] if len(shows) == 1 else "neither"
                env.log.info(f"{case.describe()}: model uses the {case.expected} entry, DAC shows {case.seen}")
                if case.seen != case.expected:
                    failures.append(f"{case.describe()}: DAC shows the {case.seen} entry, the model the"
                                    f" {case.expected} one")
            if {c.expected for c in cases} != {"old", "new"}:
                raise DesignError(f"the cases reach only {sorted({c.expected for c in cases})} entries")
            await conclude(env, "waveform_write_timing", failures, "pulses used the wrong waveform entry")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class waveform_write_timing(TopTest):
    """A waveform entry rewritten 10 to 15 cycles before the first word of a PLAY of it,
    on two channels and at offsets 0 and 5. The old and new entries differ in START and
    LENGTH, and the DAC must show the old one up to c + 12 and the new one from c + 13."""

    sequence = WaveformWriteTimingSequence


# Read right after write

READ_DISTANCES = (-1, 0, 1, 2)


@dataclass
class ReadCase:
    name: str
    addr: int
    old: int
    new: int
    phase: str
    write_cycle: int
    distance: int

    @property
    def read_cycle(self):
        return self.write_cycle + self.distance

    def describe(self):
        return f"{self.name} ({self.phase}), write in cycle A = {self.write_cycle}, AR in A{self.distance:+d}"


def read_targets():
    return [
        ("COEF_A", rm.disc_addr(LAST_TONE, rm.DISC_COEF_A), 0x15555, 0x2AAAA),
        ("TBL_VALUE", rm.REG_TBL_SHADOW + rm.TBL_VALUE, 0x5A5A5A5A, 0xA5A5A5A5),
        ("waveform", rm.wave_addr(LAST_CHANNEL, rm.WAVES - 1), rm.wave_word(0x55, 0x556), rm.wave_word(0xAA, 0xAAB)),
        ("IRQ_ENABLE", rm.REG_IRQ_ENABLE, 0x155, 0x0AA),
    ]


def read_write_registers():
    """Every read-write register of the build with the bits it holds."""
    registers = [(rm.disc_addr(t, offset), mask) for t in range(BUILD.n_tones) for offset, mask in DISC_FIELDS.items()]
    registers += [(rm.REG_TBL_SHADOW + offset, mask) for offset, mask in TBL_FIELDS.items()]
    registers += [(rm.wave_addr(c, w), WAVE_FIELDS) for c in range(BUILD.n_drive) for w in range(rm.WAVES)]
    registers.append((rm.REG_IRQ_ENABLE, (1 << len(rm.ERR_NAMES)) - 1))
    return registers


# Cycles between the pairs of the sweep, the least that both directions allow
PAIR_SPACING = 4


class ReadAfterWriteSequence(TopSequence):
    async def body(self):
        rng = rng_for(85)
        env = self.bench()
        await env.start()
        cases = []
        sweep = []
        failures = []

        async def steps():
            # Write every read-write register at the fastest rate and read it back
            registers = read_write_registers()
            values = {addr: int(rng.integers(1 << 32)) & mask for addr, mask in registers}
            accepted = await timed_burst(env, env.edge() + 3, list(values.items()))
            env.log.info(f"{len(registers)} read-write registers written from cycle {accepted[0]} to {accepted[-1]}")
            await read_many(env, list(values))

            # Flip every bit of each register and read it with AR one cycle after the write
            first = env.edge() + 4
            for index, (addr, mask) in enumerate(registers):
                write_cycle = first + PAIR_SPACING * index
                write = cocotb.start_soon(timed_write(env, write_cycle, addr, values[addr] ^ mask))
                read = cocotb.start_soon(timed_read(env, write_cycle + 1, addr))
                await write
                await read
                env.axil.write_if.b_channel.clear()
                env.axil.read_if.r_channel.clear()
                sweep.append(ReadCase(register_name(BUILD, addr), addr, values[addr], values[addr] ^ mask, "sweep",
                                      write_cycle, 1))
            await settle(env)
            env.log.info(f"{len(sweep)} registers written and read with AR one cycle after the write")

            for phase in ("idle", "running"):
                if phase == "running":
                    await env.write(rm.REG_CTRL, rm.CTRL_START)
                    await env.until_word(4)
                for name, addr, old, new in read_targets():
                    for distance in READ_DISTANCES:
                        await env.write(addr, old)
                        case = ReadCase(name, addr, old, new, phase, env.edge() + 4, distance)
                        write = cocotb.start_soon(timed_write(env, case.write_cycle, addr, new))
                        read = cocotb.start_soon(timed_read(env, case.read_cycle, addr))
                        await write
                        await read
                        await settle(env, 6)
                        cases.append(case)
                env.log.info(f"{phase}: {len(read_targets()) * len(READ_DISTANCES)} write and read pairs done")

            # Judge each read by the model over the cycles R and R + 1
            model = ReadModel(env.model().predict())
            stale = []
            for case in sweep:
                first, _, addr, data, resp = read_of(env, case.read_cycle, case.addr)
                want = model.expect(addr, first, first + 1)
                if want.values != {case.new}:
                    raise DesignError(f"{case.describe()}: the model allows {want.describe()}, the case needs the new"
                                      f" value {case.new:#x}")
                if resp != rm.RESP_OKAY or data != case.new:
                    stale.append(case.addr)
                    failures.append(f"{case.describe()}: read returned {data:#x} with response {resp}, expected the"
                                    f" new value {case.new:#x} (old {case.old:#x})")
            env.log.info(f"sweep: {len(sweep) - len(stale)} of {len(sweep)} reads with AR in A+1 returned the new"
                         f" value")
            for case in cases:
                first, _, addr, data, resp = read_of(env, case.read_cycle, case.addr)
                want = model.expect(addr, first, first + 1)
                names = {case.old: "old", case.new: "new"}
                allowed = sorted(names.get(v, f"{v:#x}") for v in want.values)
                planned = ["old"] if case.distance < 0 else ["new", "old"] if case.distance == 0 else ["new"]
                if allowed != planned:
                    raise DesignError(f"{case.describe()}: the model allows {allowed}, the case needs {planned}")
                got = names.get(data, f"{data:#x}")
                env.log.info(f"{case.describe()}: read returned the {got} value, the model allows {allowed}")
                if resp != rm.RESP_OKAY or not want.accepts(data):
                    failures.append(f"{case.describe()}: read returned {data:#x} ({got}) with response {resp},"
                                    f" expected {want.describe()}")
            await conclude(env, "read_after_write", failures, "reads returned a value the model does not allow")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class read_after_write(TopTest):
    """Every read-write register written back to back and read back, then written again
    in cycle A and read with AR in A + 1. A discriminator shadow field, a table shadow
    field, a waveform entry and IRQ_ENABLE are also read with AR in A - 1, A and A + 2,
    while idle and while running. AR in A + 1 or later must return the new value, AR in
    A - 1 the old one."""

    sequence = ReadAfterWriteSequence


# Pushes at the fastest write rate

PUSH_WAVES = 4
PUSH_ENVELOPE = 72
EARLY_PLAY = rm.play(8 * 6 + 2, 0)
SWEEP_WORD = 58
SWEEP_ENVELOPE = 16

# Retune of the first burst
FREQ_WORD = 0x0A3D70A4
PHASE_WORD = 0x9E3779B9
RETUNE = 8 * 20 + 3


def push_waveform(wave):
    return wave, 12 + 2 * wave


def sweep_instruction(queue):
    """An instruction of its own for each queue, pushed word by word across every queue."""
    if queue >= rm.DRIVE_QUEUE_FIRST:
        channel = queue - rm.DRIVE_QUEUE_FIRST
        return rm.play(8 * (SWEEP_WORD + channel) + 3 * channel % 8, 0)
    return rm.window(8 * (SWEEP_WORD + queue) + 5 * queue % 8, 16)


def interleave(first, second):
    return [write for pair in zip(first, second) for write in pair]


def clear(queue):
    return (rm.queue_addr(queue, rm.QUEUE_CLEAR), 1)


class PushAtMinimumSpacingSequence(TopSequence):
    async def body(self):
        rng = rng_for(82)
        env = self.bench(AdcStimulus(BUILD.n_lines, noise(rng, 120)))
        await env.start()
        queues = [drive_queue(channel) for channel in range(4)]
        failures = []

        async def steps():
            # Load four channels and a PLAY of channel 2 that issues while idle
            writes = []
            for channel, queue in enumerate(queues):
                writes += envelope_writes(channel, smooth_envelope(rng, PUSH_ENVELOPE))
                for wave in range(PUSH_WAVES):
                    writes.append((rm.wave_addr(channel, wave), rm.wave_word(*push_waveform(wave))))
                writes += push_instr(queue, rm.set_freq(0, rm.freq_word(0.02 + 0.015 * channel)))
                writes += push_instr(queue, rm.set_phase(0, (2 * channel + 1) << 28))
            writes += push_instr(queues[2], EARLY_PLAY)
            for channel in range(len(queues), BUILD.n_drive):
                writes += envelope_writes(channel, smooth_envelope(rng, SWEEP_ENVELOPE))
                writes.append((rm.wave_addr(channel, 0), rm.wave_word(*push_waveform(0))))
            await write_many(env, writes)

            # Push four instructions back to back, two queues interleaved, and two partial
            # pushes that a CLEAR cuts
            burst = []
            burst += push_instr(queues[0], rm.set_freq(RETUNE, FREQ_WORD))
            burst += push_instr(queues[0], rm.set_phase(RETUNE, PHASE_WORD))
            burst += push_instr(queues[0], rm.play(8 * 24 + 5, 1))
            burst += push_instr(queues[0], rm.play(8 * 40 + 1, 2))
            burst += interleave(push_instr(queues[1], rm.play(8 * 30 + 6, 3)),
                                push_instr(0, rm.window(8 * 30 + 2, 40)))
            cut = push_instr(queues[2], rm.play(8 * 50 + 1, 2))
            burst += cut[:2] + [clear(queues[2])] + cut[3:]
            burst += push_instr(queues[3], rm.play(8 * 45 + 4, 0))[:3] + [clear(queues[3])]
            burst += push_instr(queues[3], rm.play(8 * 55 + 7, 1))
            accepted = await timed_burst(env, env.edge() + 3, burst)
            env.log.info(f"{len(burst)} pushes and CLEARs accepted every {WRITE_SPACING} cycles from cycle"
                         f" {accepted[0]} to {accepted[-1]}")

            # Push one instruction to every queue, word by word across the queues
            words = {queue: push_instr(queue, sweep_instruction(queue)) for queue in BUILD.queues}
            accepted = await timed_burst(env, env.edge() + 3, [words[q][k] for k in range(4) for q in BUILD.queues])
            env.log.info(f"{len(BUILD.queues)} queues pushed word by word from cycle {accepted[0]} to {accepted[-1]}")
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(SWEEP_WORD + BUILD.n_drive + 8)

            # Stop between PUSH2 and PUSH3
            staged = push_instr(queues[1], rm.play(8 * 20 + 4, 2))
            accepted = await timed_burst(env, env.edge() + 3, staged[:3] + [(rm.REG_CTRL, rm.CTRL_STOP)] + staged[3:])
            env.log.info(f"STOP accepted in cycle {accepted[3]} between PUSH2 in {accepted[2]} and PUSH3 in"
                         f" {accepted[4]}")
            await env.cycles(rm.STOP_DRAIN + 8)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(40)

            # Stop with PUSH0 right behind
            accepted = await timed_burst(env, env.edge() + 3, [(rm.REG_CTRL, rm.CTRL_STOP)]
                                         + push_instr(queues[2], rm.play(8 * 25 + 3, 3)))
            env.log.info(f"STOP accepted in cycle {accepted[0]}, PUSH0 in {accepted[1]}")
            await env.cycles(rm.STOP_DRAIN + 8)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(50)

            # Compare the planned starts and windows with the model, then the starts with the DAC
            planned = {
                0: {0: [(8 * 24 + 5, 1), (8 * 40 + 1, 2)], 1: [(8 * 30 + 6, 3)], 2: [(EARLY_PLAY.sample, 0)],
                    3: [(8 * 55 + 7, 1)]},
                1: {},
                2: {2: [(8 * 25 + 3, 3)]},
            }
            for channel in range(BUILD.n_drive):
                planned[0].setdefault(channel, []).append((sweep_instruction(drive_queue(channel)).sample, 0))
            prediction = env.model().predict()
            if len(prediction.runs) != len(planned):
                raise DesignError(f"{len(prediction.runs)} runs, planned {len(planned)}")
            windows = {t: [(r.start, r.count) for r in prediction.records[t] if r.run == 0] for t in BUILD.tone_queues}
            for tone, found in windows.items():
                sweep = sweep_instruction(tone)
                want = [(8 * 30 + 2, 40)] if tone == 0 else []
                want.append((sweep.sample, (sweep.arg & 0xFFFF) + 1))
                if found != want:
                    raise DesignError(f"tone {tone}: the model opens windows {found}, the test plans {want}")
            for run_index, channels in planned.items():
                for channel in range(BUILD.n_drive):
                    player = prediction.players[(run_index, channel)]
                    starts = [(s.sample, s.wave) for s in player.starts]
                    if starts != channels.get(channel, []):
                        raise DesignError(f"run {run_index} channel {channel}: the model starts {starts},"
                                          f" the test plans {channels.get(channel, [])}")
                    shown = dac_agrees(env, prediction, [channel], run_cycles(prediction, run_index))
                    env.log.info(f"run {run_index} channel {channel}: starts {starts},"
                                 f" DAC {'agrees' if shown else 'differs'}")
                    if not shown:
                        failures.append(f"run {run_index} channel {channel}: the DAC does not show the starts"
                                        f" {starts} alone")
            illegal = prediction.counters[rm.COUNT_ILLEGAL]
            if illegal != (2, 2):
                raise DesignError(f"the model counts {illegal} illegal instructions, the test plans 2")
            retune = [i for i in prediction.queues[queues[0]].commands() if i.sample == RETUNE]
            env.log.info(f"channel 0 retuned by {[i.instr.describe() for i in retune]}")
            await conclude(env, "push_at_minimum_spacing", failures, "channels differ from the pushed instructions")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class push_at_minimum_spacing(TopTest):
    """Pushes with every write two cycles after the one before: four instructions back to
    back, two queues interleaved word by word, every queue of the build interleaved word
    by word, CLEAR after PUSH1 with PUSH3 or a whole push right behind it, and STOP
    between PUSH2 and PUSH3 or right before PUSH0. The cut pushes commit zeros in words
    0 to 2, so they are skipped as illegal."""

    sequence = PushAtMinimumSpacingSequence


# Commits right after the last shadow write

PERIOD = 64
PERIODS = 8
ADC_LEVEL = 2000
ENTRY = 5
ARM_TIMEOUT = 100
DISC_BURST_WORD = -30
TABLE_BURST_WORD = 10
DISC_WINDOW = (8, 16)
BRANCH_WINDOW = (40, 8)
ACTION_WAVES = {0: (3, 8), 1: (1, 16), 2: (2, 24), 3: (0, 12)}
ACTION_ENVELOPE = 64
HIGH_CHANNEL = 9

DISC_FIRST = dict(shift=0, coef_a=1, coef_b=0, thr0=0, thr1=1 << 46)
DISC_STEPS = [
    (rm.DISC_COEF_A, dict(coef_a=-1)),
    (rm.DISC_COEF_B, dict(coef_b=-2)),
    (rm.DISC_THR0_LO, dict(thr0=0xFFFFFFFF)),
    (rm.DISC_THR0_HI, dict(thr0=-1)),
    (rm.DISC_THR1_HI, dict(thr1=0)),
    (rm.DISC_THR1_LO, dict(thr1=0x7FFFFFFF)),
    (rm.DISC_SHIFT, dict(shift=24, thr0=1000)),
]
ENTRY_FIRST = dict(mask=1, value=1, actions={1: 1}, enable=1)
TABLE_STEPS = [
    (rm.TBL_ACT_WAVE_LO, dict(actions={1: 2})),
    (rm.TBL_VALUE, dict(value=0)),
    (rm.TBL_MASK, dict(mask=0)),
    (rm.TBL_ENABLE, dict(enable=0)),
    (rm.TBL_ACT_ENABLE, dict(enable=1, actions={2: 3})),
    (rm.TBL_ACT_WAVE_HI, dict(actions={2: 3, HIGH_CHANNEL: 1})),
    (rm.TBL_VALUE, dict(mask=1, value=1)),
]
DISC_NAMES = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI"]
TABLE_NAMES = ["MASK", "VALUE", "ACT_ENABLE", "ACT_WAVE_LO", "ACT_WAVE_HI", "ENABLE"]


def disc_writes(tone, settings):
    s = Script(BUILD)
    s.discriminator(tone, **settings)
    return [(a, d) for _, a, d in s.ops]


def entry_writes(settings):
    s = Script(BUILD)
    s.entry(ENTRY, settings["mask"], settings["value"], settings["actions"], settings["enable"])
    return [(a, d) for _, a, d in s.ops]


def last_before_commit(writes, addr):
    """The shadow writes with the one to `addr` moved last, then the commit."""
    fields = [w for w in writes[:-1] if w[0] != addr] + [w for w in writes[:-1] if w[0] == addr]
    return fields + writes[-1:]


def shadow(writes, base):
    return {a - base: d for a, d in writes[:-1]}


def chain(first, steps):
    """Each step's settings, from the first and the changes of every step."""
    sets = [dict(first)]
    for _, change in steps:
        sets.append({**sets[-1], **change})
    return sets


def action(entry, result_vector):
    """Starts of a taken entry on the build's channels, or None when it does not match."""
    if not entry.enable or (result_vector ^ entry.value) & entry.mask:
        return None
    return tuple((c, entry.act_wave[c]) for c in range(BUILD.n_drive) if entry.act_enable >> c & 1)


class CommitAfterShadowWriteSequence(TopSequence):
    async def body(self):
        rng = rng_for(83)
        words = PERIOD * (PERIODS + 2)
        adc = AdcStimulus(BUILD.n_lines, {line: np.full(8 * words, ADC_LEVEL) for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        disc_base = rm.disc_addr(LAST_TONE, 0)
        disc_sets = chain(DISC_FIRST, DISC_STEPS)
        table_sets = chain(ENTRY_FIRST, TABLE_STEPS)
        disc_bursts = [last_before_commit(disc_writes(LAST_TONE, s), disc_base + field)
                       for s, (field, _) in zip(disc_sets[1:], DISC_STEPS)]
        table_bursts = [last_before_commit(entry_writes(s), rm.REG_TBL_SHADOW + field)
                        for s, (field, _) in zip(table_sets[1:], TABLE_STEPS)]
        action_channels = [c for c in (1, 2, HIGH_CHANNEL) if c < BUILD.n_drive]
        live_reads = []
        failures = []

        async def steps():
            # Set tone 0 to read 1 in every window and the last tone to the first set
            writes = disc_writes(0, DISC_FIRST) + disc_writes(LAST_TONE, DISC_FIRST) + entry_writes(ENTRY_FIRST)
            for channel in action_channels:
                writes += envelope_writes(channel, smooth_envelope(rng, ACTION_ENVELOPE))
                writes += [(rm.wave_addr(channel, wave), rm.wave_word(*shape)) for wave, shape in ACTION_WAVES.items()]
                writes += push_instr(drive_queue(channel), rm.set_freq(0, rm.freq_word(0.02 * channel)))
            writes += push_instr(LAST_TONE, rm.set_phase(0, 1 << 29))
            for k in range(PERIODS):
                writes += push_instr(LAST_TONE, rm.window(8 * (PERIOD * k + DISC_WINDOW[0]), DISC_WINDOW[1]))
                sample = 8 * (PERIOD * k + BRANCH_WINDOW[0])
                writes += push_instr(0, rm.window(sample, BRANCH_WINDOW[1]))
                writes += push_instr(drive_queue(0), rm.wait_branch(sample, 1, ENTRY, ENTRY, ARM_TIMEOUT))
            await write_many(env, writes)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]

            # Commit the settings and the entry right after each last shadow write, and read
            # the live field one cycle after TBL_COMMIT
            for k in range(1, PERIODS):
                accepted = await timed_burst(env, run.cycle_of_word(PERIOD * k + DISC_BURST_WORD), disc_bursts[k - 1])
                field = DISC_NAMES[DISC_STEPS[k - 1][0] // 4]
                env.log.info(f"period {k}: {field} written in cycle {accepted[-2]}, COMMIT in {accepted[-1]}")
                first = run.cycle_of_word(PERIOD * k + TABLE_BURST_WORD)
                commit = first + WRITE_SPACING * (len(table_bursts[k - 1]) - 1)
                live = rm.REG_TBL_LIVE + rm.TBL_STRIDE * ENTRY + TABLE_STEPS[k - 1][0]
                read = cocotb.start_soon(timed_read(env, commit + 1, live))
                accepted = await timed_burst(env, first, table_bursts[k - 1])
                live_reads.append((await read, live))
                await settle(env)
                field = TABLE_NAMES[TABLE_STEPS[k - 1][0] // 4]
                env.log.info(f"period {k}: TBL {field} written in cycle {accepted[-2]}, TBL_COMMIT in"
                             f" {accepted[-1]}, live entry read with AR in {accepted[-1] + 1}")
            await env.until_word(PERIOD * PERIODS + BRANCH_WINDOW[0])
            await read_many(env, [rm.REG_TBL_LIVE + rm.TBL_STRIDE * ENTRY + 4 * f for f in range(len(TABLE_NAMES))])

            prediction = env.model().predict()
            model = ReadModel(prediction)

            # Check that each result after a commit follows the new set
            records = [r for r in prediction.records[LAST_TONE] if r.run == 0]
            received = env.uvm.result_board.received.get(LAST_TONE, [])
            for k, (field, _) in enumerate(DISC_STEPS, 1):
                record = records[k]
                new = DiscSettings.from_shadow(shadow(disc_bursts[k - 1], disc_base))
                missed = shadow(disc_bursts[k - 1], disc_base)
                missed[field] = shadow(disc_writes(LAST_TONE, disc_sets[k - 1]), disc_base)[field]
                missed = DiscSettings.from_shadow(missed)
                outcome = outcome_options(record.i, record.q, record.tol, new)
                if record.settings != [new] or len(record.states) != 1 or len(record.leaks) != 1:
                    raise DesignError(f"period {k}: the model judges {record.describe()} by {record.settings}")
                if outcome == outcome_options(record.i, record.q, record.tol, missed):
                    raise DesignError(f"period {k}: {DISC_NAMES[field // 4]} does not decide the outcome")
                got = received[k][1] if k < len(received) else None
                want = (record.state, record.leak)
                seen = None if got is None else (got.state, got.leak)
                env.log.info(f"period {k}: {record.describe()} after the {DISC_NAMES[field // 4]} commit,"
                             f" state and leak {seen}, the new set gives {want}")
                if seen != want:
                    failures.append(f"period {k}: {record.describe()} judged {seen}, the new set gives {want}")

            # Check that each arm after a commit sees the new entry
            arms = sorted((a for a in prediction.arms if a.channel == 0 and a.word is not None), key=lambda a: a.word)
            table_base = rm.REG_TBL_SHADOW
            for k, (field, _) in enumerate(TABLE_STEPS, 1):
                arm = arms[k]
                new = Entry.from_shadow(shadow(table_bursts[k - 1], table_base))
                missed = shadow(table_bursts[k - 1], table_base)
                missed[field] = shadow(entry_writes(table_sets[k - 1]), table_base)[field]
                missed = Entry.from_shadow(missed)
                model_starts = tuple((c, w) for c, w, _ in arm.starts) if arm.taken else None
                if arm.satisfied_word is None or model_starts != action(new, arm.result_vector):
                    raise DesignError(f"period {k}: the model gives {arm.describe()} with {model_starts}")
                name = TABLE_NAMES[field // 4]
                contrast = action(new, arm.result_vector) != action(missed, arm.result_vector)
                channels = sorted({c for starts in (action(new, arm.result_vector), action(missed, arm.result_vector))
                                   for c, _ in starts or ()})
                first = run.cycle_of_word(arm.satisfied_word + rm.FEEDBACK_LATENCY)
                shown = dac_agrees(env, prediction, channels, range(first - 1, first + 5))
                env.log.info(f"period {k}: arm after the TBL {name} commit starts {model_starts},"
                             f" without the {name} write {action(missed, arm.result_vector)},"
                             f" DAC {'agrees' if shown else 'differs'}")
                if not contrast:
                    env.log.info(f"period {k}: {name} makes no difference on this build's channels,"
                                 f" so only the live read checks it")
                if not shown:
                    failures.append(f"period {k}: the DAC does not show the new entry's starts {model_starts}")

                # Check the live read with AR one cycle after the commit
                first_read, addr = live_reads[k - 1]
                _, _, _, data, resp = read_of(env, first_read, addr)
                want = model.expect(addr, first_read, first_read + 1)
                before = ReadModel(prediction).expect(addr, first_read - 3, first_read - 3)
                if len(want.values) != 1 or want.values == before.values:
                    raise DesignError(f"period {k}: the live {name} read cannot tell the commit, the model"
                                      f" allows {want.describe()}")
                env.log.info(f"period {k}: live {name} read with AR in cycle {first_read} returned {data:#x},"
                             f" the new entry holds {want.describe()}")
                if resp != rm.RESP_OKAY or not want.accepts(data):
                    failures.append(f"period {k}: live {name} read returned {data:#x} with response {resp},"
                                    f" expected {want.describe()}")
            await conclude(env, "commit_after_shadow_write", failures,
                           "results, arms or live reads missed the last shadow write")

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class commit_after_shadow_write(TopTest):
    """Settings and table commits accepted two cycles after their last shadow write, with
    a different field written last in each period. Every result and arm far after a
    commit must follow the new set or entry, and a read of the live entry with AR one
    cycle after TBL_COMMIT must return the new field."""

    sequence = CommitAfterShadowWriteSequence


# Envelope groups at the fastest write rate

DENSE_CHANNEL = 0
DENSE_FIRST = 40
DENSE_WORDS = 140
DENSE_LENGTH = 24
DENSE_OFFSETS = (0, 3)
IDLE_GROUP = 40
REFUSED_GROUP = 300
HELD_GROUP = REFUSED_GROUP + 1
SPARE_WAVE = 8


def group_writes(channel, group, samples):
    return envelope_writes(channel, samples, first=8 * group)


def answer_of(env, watch, cycle, addr):
    """Response and answer cycle of the write accepted in `cycle` to `addr`."""
    index = next(i for i, w in enumerate(env.writes) if w[0] == cycle and w[1] == addr)
    return env.write_resps[index][1], watch.write_answers[index]


class EnvelopeGroupFullSpeedSequence(TopSequence):
    async def body(self):
        rng = rng_for(84)
        env = self.bench()
        await env.start()
        watch = ResponseWatch(env)
        groups = Groups()
        failures = []

        def expect_answer(what, cycle, addr, want):
            seen = answer_of(env, watch, cycle, addr)
            env.log.info(f"{what}: accepted in cycle {cycle}, answered {seen[0]} in cycle {seen[1]},"
                         f" expected {want[0]} in cycle {want[1]}")
            if seen != want:
                failures.append(f"{what}: answered {seen[0]} in cycle {seen[1]}, expected {want[0]} in cycle {want[1]}")

        async def steps():
            # Load the played groups, the groups rewritten later and the dense program
            writes = envelope_writes(DENSE_CHANNEL, smooth_envelope(rng, 32))
            rewritten = ((DENSE_CHANNEL, REFUSED_GROUP), (DENSE_CHANNEL, HELD_GROUP), (LAST_CHANNEL, IDLE_GROUP))
            for channel, group in rewritten:
                samples = smooth_envelope(rng, 8)
                groups.set(channel, 8 * group, samples)
                writes += group_writes(channel, group, samples)
            writes.append((rm.wave_addr(DENSE_CHANNEL, 0), rm.wave_word(0, DENSE_LENGTH)))
            writes.append((rm.wave_addr(DENSE_CHANNEL, SPARE_WAVE), rm.wave_word(8 * REFUSED_GROUP // 16, 16)))
            writes.append((rm.wave_addr(LAST_CHANNEL, SPARE_WAVE), rm.wave_word(8 * IDLE_GROUP // 16, 8)))
            writes += push_instr(drive_queue(DENSE_CHANNEL), rm.set_freq(0, rm.freq_word(0.04)))
            writes += push_instr(drive_queue(LAST_CHANNEL), rm.set_freq(0, rm.freq_word(0.06)))
            starts = [(DENSE_FIRST + k, DENSE_OFFSETS[k % 2]) for k in range(DENSE_WORDS)]
            for word, offset in starts:
                writes += push_instr(drive_queue(DENSE_CHANNEL), rm.play(8 * word + offset, 0))
            await write_many(env, writes)
            await env.cycles(80)

            # Write a whole group at the fastest rate while idle and read it in the commit's answer cycle
            samples = smooth_envelope(rng, 8)
            first = env.edge() + 3
            commit = first + WRITE_SPACING * 7
            probe = rm.env_addr(LAST_CHANNEL, 8 * IDLE_GROUP + 3)
            read = cocotb.start_soon(timed_read(env, commit + 2, probe))
            await timed_burst(env, first, group_writes(LAST_CHANNEL, IDLE_GROUP, samples))
            await read
            await env.to_edge(commit + 2 + READ_LAST)
            await settle(env)
            groups.set(LAST_CHANNEL, 8 * IDLE_GROUP, samples)
            expect_answer("idle commit", commit, rm.env_addr(LAST_CHANNEL, 8 * IDLE_GROUP + 7),
                          (rm.RESP_OKAY, commit + 2))
            _, _, _, data, resp = read_of(env, commit + 2, probe)
            want = groups.samples[(LAST_CHANNEL, 8 * IDLE_GROUP + 3)]
            env.log.info(f"read with AR in the commit's answer cycle {commit + 2} returned {data:#010x},"
                         f" the new group holds {want:#010x}")
            if (resp, data) != (rm.RESP_OKAY, want):
                failures.append(f"read with AR in cycle {commit + 2} returned {resp} {data:#010x},"
                                f" expected OKAY {want:#010x}")
            await groups.read(env, [(LAST_CHANNEL, 8 * IDLE_GROUP + k) for k in range(8)], failures)

            # Commit a bank 1 group that waits for a free cycle under starts on every word
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(DENSE_FIRST + 4)
            hold = BankHold()
            hold_run(env, hold, starts, group=0, length=DENSE_LENGTH)
            samples = smooth_envelope(rng, 8)
            await timed_burst(env, env.edge() + 3, group_writes(DENSE_CHANNEL, HELD_GROUP, samples)[:7])
            commit = env.edge() + 3
            while hold.first_free(HELD_GROUP % 2, commit + 1, commit + ENV_WAIT) in (None, commit + 1):
                commit += 1
            placed = hold.first_free(HELD_GROUP % 2, commit + 1, commit + ENV_WAIT)
            addr, data = group_writes(DENSE_CHANNEL, HELD_GROUP, samples)[7]
            await timed_write(env, commit, addr, data)
            await env.to_edge(commit + ENV_WAIT + 1)
            await settle(env)
            groups.set(DENSE_CHANNEL, 8 * HELD_GROUP, samples)
            expect_answer("held commit", commit, addr, (rm.RESP_OKAY, placed + 1))

            # Write a bank 0 group at the fastest rate, whose commit finds no free cycle
            refused = smooth_envelope(rng, 8)
            first = env.edge() + 3
            commit = first + WRITE_SPACING * 7
            if hold.first_free(REFUSED_GROUP % 2, commit + 1, commit + ENV_WAIT) is not None:
                raise DesignError(f"bank 0 has a free cycle within {ENV_WAIT} cycles of cycle {commit}")
            await timed_burst(env, first, group_writes(DENSE_CHANNEL, REFUSED_GROUP, refused))
            expect_answer("refused commit", commit, rm.env_addr(DENSE_CHANNEL, 8 * REFUSED_GROUP + 7),
                          (rm.RESP_SLVERR, commit + ENV_WAIT + 1))
            word = env.timebase.word(env.cycle)
            env.log.info(f"accesses under the starts done by word {word}, the starts end at word"
                         f" {DENSE_FIRST + DENSE_WORDS}")
            if word + 16 >= DENSE_FIRST + DENSE_WORDS:
                raise DesignError(f"the accesses ran to word {word}, too close to the end of the starts")

            # Repeat the refused commit alone once idle, and read both groups back
            await env.until_word(DENSE_FIRST + DENSE_WORDS + 4)
            await env.write(rm.REG_CTRL, rm.CTRL_STOP)
            await env.cycles(rm.STOP_DRAIN + 8)
            addr, data = group_writes(DENSE_CHANNEL, REFUSED_GROUP, refused)[7]
            commit = await timed_write(env, env.edge() + 3, addr, data)
            await settle(env, ENV_WAIT + 3)
            groups.set(DENSE_CHANNEL, 8 * REFUSED_GROUP, refused)
            expect_answer("repeated commit", commit, addr, (rm.RESP_OKAY, commit + 2))
            await groups.read(env, [(DENSE_CHANNEL, 8 * g + k) for g in (REFUSED_GROUP, HELD_GROUP) for k in range(8)],
                              failures)

            # Play the rewritten groups
            await write_many(env, push_instr(drive_queue(DENSE_CHANNEL), rm.play(8 * 30, SPARE_WAVE))
                             + push_instr(drive_queue(LAST_CHANNEL), rm.play(8 * 34 + 2, SPARE_WAVE))
                             + [(rm.REG_CTRL, rm.CTRL_START)])
            await env.until_word(50)
            _, (refused_writes, _) = await finish(env, watch, "envelope_group_full_speed", failures)
            assert len(refused_writes) == 1, f"{len(refused_writes)} commits refused, planned 1"

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class envelope_group_full_speed(TopTest):
    """Envelope groups written at the fastest rate: one while idle, read back from the
    commit's answer cycle on, and one under starts on every word whose commit is refused
    and then repeated alone, which must commit the seven staged samples. A bank 1 commit
    that waits for its bank is placed as the bank holds give."""

    sequence = EnvelopeGroupFullSpeedSequence
