"""Each row of the sticky error table at the ports of etq_top."""

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from model.stimulus import AdcStimulus
from test_control_lib import (BUILD, H, check_all, envelope_writes, instr_words, push_instr, push_writes,
                              read_many, rng_for, smooth_envelope, tone_signal, write_many)

TONE_FREQ = rm.freq_word(0.0625)
LAST_CHANNEL = BUILD.n_drive - 1
LAST_TONE = BUILD.n_tones - 1


def drive_queue(channel):
    return H.ETQ_QUEUE_OF_DRIVE(channel)


def pulse_setup(rng, channel_list, length=12):
    """Envelope of eight groups and waveforms 0 to 3 on each channel."""
    writes = []
    for channel in channel_list:
        writes += envelope_writes(channel, smooth_envelope(rng, 64))
        for wave in range(4):
            writes.append((H.ETQ_WAVE(channel, wave), H.ETQ_WAVE_VALUE(wave % 2, length + 3 * wave)))
    return writes


def disc_writes(tone, shift=8, coef_a=1, coef_b=0, thr0=0, thr1=1 << 46):
    values = [shift, coef_a & H.ETQ_DISC_COEF_MASK, coef_b & H.ETQ_DISC_COEF_MASK, thr0 & 0xFFFFFFFF,
              (thr0 >> 32) & H.ETQ_DISC_THR_HI_MASK, thr1 & 0xFFFFFFFF, (thr1 >> 32) & H.ETQ_DISC_THR_HI_MASK]
    names = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI", "COMMIT"]
    return [(H.value(f"ETQ_DISC_{n}", tone), v) for n, v in zip(names, values + [1])]


def entry_writes(index, mask, value, actions):
    low = high = enable = 0
    for channel, wave in actions.items():
        enable |= 1 << channel
        if channel < 8:
            low |= wave << H.ETQ_TBL_ACT_WAVE_SHIFT(channel)
        else:
            high |= wave << H.ETQ_TBL_ACT_WAVE_SHIFT(channel)
    return [(H.ETQ_TBL_MASK, mask), (H.ETQ_TBL_VALUE, value), (H.ETQ_TBL_ACT_ENABLE, enable),
            (H.ETQ_TBL_ACT_WAVE_LO, low), (H.ETQ_TBL_ACT_WAVE_HI, high), (H.ETQ_TBL_ENABLE, H.ETQ_TBL_ENABLE_BIT),
            (H.ETQ_TBL_COMMIT, index)]


async def start_run(env, writes):
    await write_many(env, writes)
    await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])


async def read_errors(env):
    await read_many(env, [H.ETQ_ERROR] + [H.ETQ_COUNT(k) for k in range(H.ETQ_COUNTERS)])


def total(prediction, counter):
    low, high = prediction.counters[counter]
    return low if low == high else (low, high)


async def push_at(env, queue, instr, cycle):
    """Push an instruction whose PUSH3 is accepted in `cycle`, so that it issues in cycle + 4."""
    words = instr_words(instr.sample, instr.opcode, instr.arg, instr.skip, instr.tone_mask)
    await env.write_burst(push_writes(queue, words)[:3])
    env.log.info(f"edge {env.edge()}: PUSH3 to queue {queue} waits for cycle {cycle}")
    await env.to_edge(cycle - 1)
    (accepted,) = await env.write_burst([(H.ETQ_QUEUE_PUSH(queue, 3), words[3])])
    assert accepted == cycle, f"PUSH3 accepted in cycle {accepted}, wanted {cycle}"


class LateInstructionsSequence(TopSequence):
    async def body(self):
        rng = rng_for(11)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 600, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        channel = LAST_CHANNEL
        queue = drive_queue(channel)

        async def steps():
            writes = pulse_setup(rng, [channel]) + disc_writes(0)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_LATE)]
            writes += push_instr(0, rm.set_freq(8 * 16, TONE_FREQ))
            await start_run(env, writes)

            # Push for the first words after START, too late even in the pre-roll
            await write_many(env, push_instr(queue, rm.set_freq(8 * 3 + 2, rm.freq_word(0.02))))
            await write_many(env, push_instr(queue, rm.play(8 * 5 + 6, 1)))
            await env.until_word(60)

            # Push a PLAY, a WINDOW and a SET_PHASE a few words ahead
            now = env.timebase.word(env.cycle)
            await write_many(env, push_instr(queue, rm.play(8 * (now + 6) + 3, 2)))
            await write_many(env, push_instr(0, rm.window(8 * (now + 5) + 6, 20)))
            await write_many(env, push_instr(queue, rm.set_phase(8 * (now + 8) + 1, 0x40000000)))

            # Push an on-time PLAY for word X, then a late one that lands on X
            run = env.timebase.runs[0]
            word = env.timebase.word(env.cycle) + 60
            await write_many(env, push_instr(queue, rm.play(8 * word + 1, 0)))
            await env.cycles(10)
            await push_at(env, queue, rm.play(8 * (word - 30) + 5, 3), run.w0 + word - 16 - 4)
            await env.until_word(word + 20)
            await read_errors(env)
            prediction = await check_all(env, "late_instructions")
            issues = prediction.queues[queue].issues + prediction.queues[0].issues
            for issue in issues:
                if issue.late:
                    env.log.info(f"late: {issue.instr.describe()} issued in word {issue.cycle - run.w0},"
                                 f" took word {issue.word}.{issue.offset} ({issue.status})")
            env.log.info(f"LATE {total(prediction, rm.COUNT_LATE)}, ILLEGAL {total(prediction, rm.COUNT_ILLEGAL)}")
            assert sum(issue.late for issue in issues) == 6
            assert [issue.status for issue in issues if issue.late].count("dropped") == 1

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class late_instructions(TopTest):
    """Instructions pushed too close to their word, in the pre-roll or while running,
    take effect on W + 16 at their own offset with LATE, and a late one that lands
    on a word already holding a command of its kind is dropped with LATE and
    ILLEGAL."""

    sequence = LateInstructionsSequence


class IllegalOpcodesSequence(TopSequence):
    async def body(self):
        rng = rng_for(12)
        adc = AdcStimulus(BUILD.n_lines, {BUILD.line_of(LAST_TONE): tone_signal(rng, 400, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        channel = 0
        queue = drive_queue(channel)
        tone = LAST_TONE

        async def steps():
            writes = pulse_setup(rng, [channel]) + disc_writes(tone)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ILLEGAL)]
            writes += push_writes(tone, instr_words(8 * 16, H.ETQ_OP_SET_FREQ, TONE_FREQ, skip=0xFF, tone_mask=0xFFFF))
            for opcode in (H.ETQ_OP_PLAY, H.ETQ_OP_WAIT_BRANCH, 0x00, 0x06, 0xFF):
                writes += push_writes(tone, instr_words(8 * 30, opcode, 0x3F00))
            writes += push_writes(tone, instr_words(8 * 31 + 2, H.ETQ_OP_WINDOW, 0xABCD0000 | 40, 0x12, 0x3456))
            for opcode in (H.ETQ_OP_WINDOW, 0x00, 0x80):
                writes += push_writes(queue, instr_words(8 * 30 + 1, opcode, 7))
            writes += push_writes(queue, instr_words(8 * 32 + 4, H.ETQ_OP_PLAY, 0xFFFFFFF2, 0x7F, 0xFFFF))
            await start_run(env, writes)
            await env.until_word(80)

            # Push illegal opcodes for words long past
            await write_many(env, push_writes(queue, instr_words(8 * 2, 0x42)))
            await write_many(env, push_writes(tone, instr_words(8 * 3, H.ETQ_OP_PLAY)))
            await env.until_word(120)
            await read_errors(env)
            prediction = await check_all(env, "illegal_opcodes")
            env.log.info(f"ILLEGAL {total(prediction, rm.COUNT_ILLEGAL)}, LATE {total(prediction, rm.COUNT_LATE)}")
            assert prediction.counters[rm.COUNT_ILLEGAL] == (10, 10)
            assert prediction.counters[rm.COUNT_LATE] == (0, 0)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class illegal_opcodes(TopTest):
    """Opcodes of no kind, and opcodes in the wrong kind of queue, are skipped with
    ILLEGAL only, even when their word has passed. Unused bits are ignored."""

    sequence = IllegalOpcodesSequence


class SecondCommandOfAKindSequence(TopSequence):
    async def body(self):
        rng = rng_for(13)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 400, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        channel = min(1, LAST_CHANNEL)
        queue = drive_queue(channel)

        async def steps():
            writes = pulse_setup(rng, [channel]) + disc_writes(0)
            writes += push_instr(queue, rm.set_freq(8 * 16, rm.freq_word(0.04)))
            writes += push_instr(queue, rm.play(8 * 40 + 1, 0))
            writes += push_instr(queue, rm.play(8 * 40 + 5, 1))
            writes += push_instr(queue, rm.set_phase(8 * 50 + 2, 0x20000000))
            writes += push_instr(queue, rm.play(8 * 50 + 2, 2))
            writes += push_instr(queue, rm.set_freq(8 * 50 + 2, rm.freq_word(0.05)))
            writes += push_instr(queue, rm.set_freq(8 * 50 + 7, rm.freq_word(0.09)))
            writes += push_instr(queue, rm.set_phase(8 * 50 + 0, 0x60000000))
            writes += push_instr(queue, rm.play(8 * 51, 3))
            # Start windows on two samples of word 30, then two on one sample of word 31
            writes += push_instr(0, rm.set_freq(8 * 30 + 3, TONE_FREQ))
            writes += push_instr(0, rm.window(8 * 30 + 3, 4))
            writes += push_instr(0, rm.window(8 * 30 + 7, 1))
            writes += push_instr(0, rm.window(8 * 31, 4))
            writes += push_instr(0, rm.window(8 * 31, 6))
            writes += push_instr(0, rm.set_phase(8 * 40, 0x10000000))
            writes += push_instr(0, rm.set_phase(8 * 40 + 4, 0x30000000))
            writes += push_instr(0, rm.window(8 * 40 + 4, 30))
            await start_run(env, writes)
            await env.until_word(90)
            await read_errors(env)
            prediction = await check_all(env, "second_command_of_a_kind")
            dropped = [i for q in (0, queue) for i in prediction.queues[q].issues if i.status == "dropped"]
            for issue in dropped:
                env.log.info(f"dropped: {issue.instr.describe()} in queue {issue.queue}")
            windows = [(r.seq, r.start, r.length) for r in prediction.records[0]]
            env.log.info(f"windows of tone 0 (number, start, length): {windows}")
            assert len(dropped) == 5 and prediction.counters[rm.COUNT_ILLEGAL] == (5, 5)
            assert windows == [(0, 8 * 30 + 3, 4), (1, 8 * 30 + 7, 1), (2, 8 * 31, 4), (3, 8 * 40 + 4, 30)]
            assert not any(r.truncated for r in prediction.records[0])

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class second_command_of_a_kind(TopTest):
    """One PLAY, SET_FREQ and SET_PHASE per queue and word, and one WINDOW per sample:
    a second one for its word (for a WINDOW, for its sample) is dropped with
    ILLEGAL, a second WINDOW on another sample of the word opens its window, and
    commands of different kinds on one sample all apply."""

    sequence = SecondCommandOfAKindSequence


class FullQueueSequence(TopSequence):
    async def body(self):
        rng = rng_for(14)
        env = self.bench()
        await env.start()
        channel = LAST_CHANNEL
        queue = drive_queue(channel)
        depth = H.ETQ_QUEUE_DEPTH

        async def steps():
            writes = pulse_setup(rng, [channel], length=8)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_QUEUE_FULL)]
            # Keep the head past word 24, so nothing issues while idle
            for k in range(depth):
                writes += push_instr(queue, rm.play(8 * (40 + k) + k % 8, k % 4))
            await write_many(env, writes)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue)])
            refused = rm.play(8 * (40 + depth + 10) + 3, 1)
            await write_many(env, push_instr(queue, refused))
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue), H.ETQ_ERROR])
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(40)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue)])
            await write_many(env, [(H.ETQ_QUEUE_PUSH(queue, 3), refused.arg)])
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue)])
            await env.until_word(40 + depth + 20)
            await read_errors(env)
            prediction = await check_all(env, "full_queue")
            resps = [w.resp for w in prediction.regs.writes]
            env.log.info(f"{resps.count(rm.RESP_SLVERR)} write answered SLVERR,"
                         f" {len(prediction.players[(0, channel)].starts)} pulses played")
            assert resps.count(rm.RESP_SLVERR) == 1
            assert prediction.players[(0, channel)].starts[-1].sample == refused.sample

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class full_queue(TopTest):
    """A PUSH3 to a queue holding 256 instructions is answered SLVERR with QUEUE_FULL,
    and repeated alone once there is room, it commits the words still staged."""

    sequence = FullQueueSequence


class WaitTimeoutSequence(TopSequence):
    async def body(self):
        rng = rng_for(15)
        adc = AdcStimulus(BUILD.n_lines, {line: tone_signal(rng, 400, [TONE_FREQ]) for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        tone = BUILD.tones_per_line * (BUILD.n_lines - 1) + 1

        async def steps():
            writes = pulse_setup(rng, [0, 1]) + disc_writes(0) + disc_writes(tone)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_TIMEOUT)]
            writes += entry_writes(9, 0, 0, {1: 2})
            for t in (0, tone):
                writes += push_instr(t, rm.set_freq(8 * 16, TONE_FREQ))
            # Close the tone's only window one sample before the arm's sample
            writes += push_instr(tone, rm.window(8 * 28, 19))
            writes += push_instr(drive_queue(0), rm.wait_branch(8 * 30 + 3, 1 << tone, 0, 63, 40))
            writes += push_instr(drive_queue(0), rm.play(8 * (30 + 40 + 20 + 16) + 2, 0))
            writes += push_instr(0, rm.window(8 * 40, 8 * 10 + 1))
            writes += push_instr(drive_queue(1), rm.wait_branch(8 * 30, 1, 9, 9, 40, skip=1))
            writes += push_instr(drive_queue(1), rm.play(8 * 90, 3))
            writes += push_instr(drive_queue(1), rm.play(8 * 100, 1))
            await start_run(env, writes)
            await env.until_word(150)
            await read_errors(env)
            prediction = await check_all(env, "wait_timeout")
            arms = {arm.channel: arm for arm in prediction.arms}
            for arm in arms.values():
                env.log.info(arm.describe())
            assert arms[0].timed_out and not arms[1].timed_out and arms[1].taken
            assert prediction.counters[rm.COUNT_TIMEOUT] == (1, 1)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class wait_timeout(TopTest):
    """An arm whose tone has no result after its sample times out at deadline + 20
    with TIMEOUT, and its queue continues there; a satisfied arm does not."""

    sequence = WaitTimeoutSequence


class WindowOverlapSequence(TopSequence):
    async def body(self):
        rng = rng_for(16)
        adc = AdcStimulus(BUILD.n_lines, {BUILD.line_of(LAST_TONE): tone_signal(rng, 400, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        tone = LAST_TONE

        async def steps():
            writes = disc_writes(tone) + [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_OVERLAP)]
            writes += push_instr(tone, rm.set_freq(8 * 16, TONE_FREQ))
            for start, length in [(8 * 30, 100), (8 * 35 + 3, 50), (8 * 50, 20), (8 * 52 + 4, 4), (8 * 53, 30),
                                  (8 * 60 + 7, 9), (8 * 61 + 7, 9), (8 * 70, 65536), (8 * 80 + 1, 8)]:
                writes += push_instr(tone, rm.window(start, length))
            await start_run(env, writes)
            await env.until_word(120)
            await read_errors(env)
            prediction = await check_all(env, "window_overlap")
            for record in prediction.records[tone]:
                env.log.info(f"window {record.describe()}")
            assert [r.truncated for r in prediction.records[tone]] == [True, False, False, False, False, True, False,
                                                                       True, False]
            assert prediction.counters[rm.COUNT_OVERLAP] == (3, 3)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class window_overlap(TopTest):
    """A window that starts before its predecessor ends truncates it with TRUNCATED
    and OVERLAP; one that starts on the sample after the predecessor's last does not."""

    sequence = WindowOverlapSequence


class StartCollisionsSequence(TopSequence):
    async def body(self):
        rng = rng_for(17)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 400, [TONE_FREQ], amplitude=12000)})
        env = self.bench(adc)
        await env.start()
        target = 1
        arms = [0, 2, 3]
        close_word = 50

        async def steps():
            writes = pulse_setup(rng, range(4)) + disc_writes(0, thr0=-(1 << 47), thr1=(1 << 47) - 1)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_COLLISION)]
            writes += entry_writes(4, 1, 1, {target: 3, 3: 1})
            writes += entry_writes(6, 1, 1, {target: 1})
            writes += push_instr(0, rm.set_freq(8 * 16, TONE_FREQ))
            writes += push_instr(0, rm.window(8 * 40 + 2, 8 * (close_word - 40) + 1))
            writes += push_instr(drive_queue(0), rm.wait_branch(8 * 30, 1, 4, 4, 100))
            writes += push_instr(drive_queue(2), rm.wait_branch(8 * 31 + 5, 1, 6, 6, 100))
            writes += push_instr(drive_queue(3), rm.wait_branch(8 * 30, 1, 4, 9, 100))
            writes += push_instr(drive_queue(target), rm.play(8 * (close_word + 32) + 6, 0))
            writes += push_instr(drive_queue(target), rm.play(8 * (close_word + 40), 2))
            await start_run(env, writes)
            await env.until_word(close_word + 80)
            await read_errors(env)
            prediction = await check_all(env, "start_collisions")
            for run, start in prediction.dropped_starts:
                env.log.info(f"dropped: channel {start.channel} {start.source} at sample {start.sample}")
            taken = [a for a in prediction.arms if a.taken]
            assert sorted(a.channel for a in taken) == arms
            assert len(prediction.dropped_starts) == 4
            assert prediction.counters[rm.COUNT_COLLISION] == (2, 2)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class start_collisions(TopTest):
    """Three taken arms start one channel on one word and a PLAY lands there too: the
    lowest arm wins and the channel counts one collision for the word. Two of the
    arms also start a second channel, which counts one more."""

    sequence = StartCollisionsSequence


class ArmCollisionsOnTwoChannelsSequence(TopSequence):
    async def body(self):
        rng = rng_for(21)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 400, [TONE_FREQ], amplitude=12000)})
        env = self.bench(adc)
        await env.start()
        close_word = 50
        targets = [1, LAST_CHANNEL]

        async def steps():
            writes = pulse_setup(rng, targets) + disc_writes(0, thr0=-(1 << 47), thr1=(1 << 47) - 1)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_COLLISION)]
            writes += entry_writes(7, 1, 1, {targets[0]: 1, targets[1]: 2})
            writes += push_instr(0, rm.set_freq(8 * 16, TONE_FREQ))
            writes += push_instr(0, rm.window(8 * 40 + 2, 8 * (close_word - 40) + 1))
            writes += push_instr(drive_queue(0), rm.wait_branch(8 * 30, 1, 7, 7, 100))
            writes += push_instr(drive_queue(2), rm.wait_branch(8 * 30 + 4, 1, 0, 63, 100))
            await start_run(env, writes)
            await env.until_word(close_word + 60)
            await read_errors(env)
            prediction = await check_all(env, "arm_collisions_on_two_channels")
            for run, start in prediction.dropped_starts:
                env.log.info(f"dropped: channel {start.channel} {start.source} at sample {start.sample}")
            assert len(prediction.dropped_starts) == 2
            assert prediction.counters[rm.COUNT_COLLISION] == (2, 2)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class arm_collisions_on_two_channels(TopTest):
    """Two taken arms start the same two channels on one word and no PLAY is there:
    each channel counts one collision for that word."""

    sequence = ArmCollisionsOnTwoChannelsSequence


class ResultDropSequence(TopSequence):
    async def body(self):
        rng = rng_for(18)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 400, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        tones_used = [0, min(2, LAST_TONE)]

        async def steps():
            writes = [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_DROP)]
            for tone in tones_used:
                writes += disc_writes(tone)
                writes += push_instr(tone, rm.set_freq(8 * 16, TONE_FREQ))
                for k in range(40):
                    writes += push_instr(tone, rm.window(8 * (30 + 2 * k) + tone, 11))
            await write_many(env, writes)
            run_start = env.cycle + 4
            env.stream.set_pause_generator(
                (run_start + 60 <= cycle < run_start + 120 for cycle in _cycles(env)))
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(130)
            await read_errors(env)
            prediction = await check_all(env, "result_drop")
            drops = [data for _, _, addr, data, _ in env.reads if addr == H.ETQ_COUNT(H.ETQ_COUNT_DROP)][-1]
            windows = sum(len(r) for r in prediction.records.values())
            env.log.info(f"DROP counted {drops} of {windows} windows")
            assert 0 < drops < windows

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class result_drop(TopTest):
    """Results that find their tone's staging full while tready is low are dropped and
    counted, every other one arrives in window order."""

    sequence = ResultDropSequence


def _cycles(env):
    while True:
        yield env.edge() + 1


class AdcGapsSequence(TopSequence):
    async def body(self):
        rng = rng_for(19)
        words = 400
        valid = {}
        for line in range(BUILD.n_lines):
            flags = np.ones(words, dtype=bool)
            flags[[33, 34, 60 + line, 61, 90 + 3 * line]] = False
            flags[150:170] = rng.random(20) > 0.5
            valid[line] = flags
        adc = AdcStimulus(BUILD.n_lines, {line: tone_signal(rng, words, [TONE_FREQ]) for line in range(BUILD.n_lines)},
                          valid)
        env = self.bench(adc)
        await env.start()

        async def steps():
            writes = [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ADC_GAP)]
            for line in range(BUILD.n_lines):
                tone = line * BUILD.tones_per_line
                writes += disc_writes(tone)
                writes += push_instr(tone, rm.set_freq(8 * 16, TONE_FREQ))
                writes += push_instr(tone, rm.window(8 * 32 + 3, 30))
                writes += push_instr(tone, rm.window(8 * 58, 8 * 6))
            # Drop tvalid while idle
            env.adc_idle_valid = lambda cycle: 0 if cycle % 3 else (1 << BUILD.n_lines) - 1
            await write_many(env, writes)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(140)
            # Stop in the gap pattern of words 150 to 169
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            await env.cycles(120)
            await read_errors(env)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(100)
            prediction = await check_all(env, "adc_gaps")
            stop_word = prediction.runs[0].stop_word
            env.log.info(f"ADC_GAP {total(prediction, rm.COUNT_ADC_GAP)}, first run stopped at word {stop_word}")
            assert prediction.counters[rm.COUNT_ADC_GAP][0] > 0

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class adc_gaps(TopTest):
    """ADC tvalid low in running cycles counts once per line and cycle, and those words
    integrate as zeros; tvalid low while idle or draining counts nothing."""

    sequence = AdcGapsSequence


class DacStallsSequence(TopSequence):
    async def body(self):
        rng = rng_for(20)
        env = self.bench()
        everything = (1 << BUILD.n_drive) - 1
        stalls = {}

        def ready(cycle):
            draw = np.random.default_rng(cycle).random()
            if draw < 0.05:
                return everything & ~(0b101 << (cycle % BUILD.n_drive))
            if draw < 0.07:
                return 0
            return everything

        env.dac_ready = ready
        await env.start()

        async def steps():
            writes = pulse_setup(rng, [0, LAST_CHANNEL]) + [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_DAC_STALL)]
            for channel in (0, LAST_CHANNEL):
                for k in range(8):
                    writes += push_instr(drive_queue(channel), rm.play(8 * (30 + 7 * k) + k, k % 4))
            await start_run(env, writes)
            await env.until_word(110)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            await env.cycles(100)
            await read_errors(env)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(40)
            prediction = await check_all(env, "dac_stalls")
            for channel, cycles in env.dac_stall.items():
                stalls[channel] = len(cycles)
            env.log.info(f"tready low in {sum(stalls.values())} channel cycles, DAC_STALL"
                         f" {total(prediction, rm.COUNT_DAC_STALL)}")
            assert prediction.counters[rm.COUNT_DAC_STALL][0] > 0

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class dac_stalls(TopTest):
    """DAC tready low counts once per channel and running cycle and never stops the
    DAC words; low while idle or draining counts nothing."""

    sequence = DacStallsSequence


class ErrorTimingSequence(TopSequence):
    async def body(self):
        words = 700
        gaps = [100, 200, 300, 400, 500, 600]
        flags = np.ones(words, dtype=bool)
        flags[gaps] = False
        adc = AdcStimulus(BUILD.n_lines, None, {0: flags})
        env = self.bench(adc)
        await env.start()

        async def steps():
            await write_many(env, [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ADC_GAP | H.ETQ_ERR_ILLEGAL | H.ETQ_ERR_QUEUE_FULL)])

            # Fill a queue while idle and push once more
            queue = drive_queue(LAST_CHANNEL)
            writes = []
            for k in range(H.ETQ_QUEUE_DEPTH + 1):
                writes += push_writes(queue, instr_words(8 * (1000 + k), H.ETQ_OP_SET_PHASE, k))
            await env.write_burst(writes)
            await env.cycles(20)
            await write_many(env, [(H.ETQ_QUEUE_CLEAR(queue), H.ETQ_QUEUE_CLEAR_BIT), (H.ETQ_ERROR, H.ETQ_ERR_ALL)])

            # Push an illegal opcode, issued at W = 26
            await write_many(env, push_writes(drive_queue(0), instr_words(8 * 50, 0x33)))
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.cycles(4)
            run = env.timebase.runs[0]
            counter = H.ETQ_COUNT(H.ETQ_COUNT_ADC_GAP)
            error = H.ETQ_ERROR

            # Clear in the gap's cycle, two cycles later and five cycles later
            plans = [((counter, 0), (error, 2)), ((error, 0), (counter, 2)),
                     ((counter, 5), (error, 7)), ((error, 5), (counter, 7))]
            for word, plan in zip(gaps, plans):
                gap = run.w0 + word
                await env.to_edge(gap - 40)
                await env.write_burst([(error, H.ETQ_ERR_ALL)])
                await env.to_edge(gap + plan[0][1] - 1)
                accepted = await env.write_burst([(addr, H.ETQ_ERR_ALL if addr == error else 0) for addr, _ in plan])
                names = ["COUNT" if addr == counter else "ERROR" for addr, _ in plan]
                env.log.info(f"gap in cycle {gap}: {names[0]} cleared in {accepted[0] - gap:+d},"
                             f" {names[1]} in {accepted[1] - gap:+d}")
                assert [a - gap for a in accepted] == [offset for _, offset in plan]
                await env.cycles(10)
                await env.raw_read(counter)
                await env.raw_read(error)

            # Read ERROR in the cycle before a gap and five cycles after it
            for word, offset in zip(gaps[4:], (-1, 5)):
                gap = run.w0 + word
                await env.to_edge(gap - 40)
                await env.write_burst([(error, H.ETQ_ERR_ALL)])
                await env.to_edge(gap + offset - 1)
                await env.raw_read(error)
            await env.until_word(gaps[-1] + 20)
            await check_all(env, "error_timing")
            for first, last, addr, data, _ in env.reads:
                env.log.info(f"read {addr:#x} in cycles {first} to {last}: {data:#x}")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class error_timing(TopTest):
    """The cycle rules of counters, ERROR and o_irq: an event shows within five
    cycles, o_irq follows ERROR one cycle later, and a clear accepted in cycle A
    keeps the events from A on and loses those before A - 4. The events are ADC
    gaps, an illegal opcode and a push refused by a full queue."""

    sequence = ErrorTimingSequence
