"""STOP, START and the drain, and queues under continuous pushes."""

import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from model.stimulus import AdcStimulus
from test_control_lib import (BUILD, H, check_all, envelope_writes, push_instr, push_writes, read_many, rng_for,
                              smooth_envelope, tone_signal, write_many)

TONE_FREQ = rm.freq_word(0.0625)
LAST_CHANNEL = BUILD.n_drive - 1
# W reads 0 after the two cycles to the pre-roll and the pre-roll itself
START_TO_WORD_0 = 2 + rm.LEAD
STOP_TO_IDLE = 3 + rm.STOP_DRAIN


def drive_queue(channel):
    return H.ETQ_QUEUE_OF_DRIVE(channel)


def pulse_setup(rng, channels, length=12):
    writes = []
    for channel in channels:
        writes += envelope_writes(channel, smooth_envelope(rng, 64))
        for wave in range(4):
            writes.append((H.ETQ_WAVE(channel, wave), H.ETQ_WAVE_VALUE(wave % 2, length + 3 * wave)))
    return writes


def disc_writes(tone, thr0=0):
    values = [8, 1, 0, thr0 & 0xFFFFFFFF, (thr0 >> 32) & 0xFFFF, 0, 0x4000]
    names = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI", "COMMIT"]
    return [(H.value(f"ETQ_DISC_{n}", tone), v) for n, v in zip(names, values + [1])]


def entry_writes(index, mask, value, actions):
    enable = sum(1 << c for c in actions)
    low = sum(w << H.ETQ_TBL_ACT_WAVE_SHIFT(c) for c, w in actions.items() if c < 8)
    high = sum(w << H.ETQ_TBL_ACT_WAVE_SHIFT(c) for c, w in actions.items() if c >= 8)
    return [(H.ETQ_TBL_MASK, mask), (H.ETQ_TBL_VALUE, value), (H.ETQ_TBL_ACT_ENABLE, enable),
            (H.ETQ_TBL_ACT_WAVE_LO, low), (H.ETQ_TBL_ACT_WAVE_HI, high), (H.ETQ_TBL_ENABLE, 1),
            (H.ETQ_TBL_COMMIT, index)]


async def stop_at(env, cycle):
    """STOP accepted in `cycle`, so that the stop word is the word of cycle + 2."""
    await env.to_edge(cycle - 1)
    (accepted,) = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
    assert accepted == cycle, f"STOP accepted in cycle {accepted}, wanted {cycle}"
    return accepted


class StopWhileWaitingSequence(TopSequence):
    async def body(self):
        rng = rng_for(41)
        env = self.bench()
        await env.start()
        channel = LAST_CHANNEL
        tone = BUILD.n_tones - 1

        async def steps():
            writes = pulse_setup(rng, [channel]) + [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_TIMEOUT)]
            writes += push_instr(drive_queue(channel), rm.wait_branch(8 * 20, 1 << tone, 0, 63, 5000))
            writes += [w for k in range(6) for w in push_instr(drive_queue(channel), rm.play(8 * (40 + 10 * k), 0))]
            await write_many(env, writes)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(100)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(drive_queue(channel))])
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            await env.cycles(100)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(drive_queue(channel)), H.ETQ_STATUS])
            writes = [w for k in range(4) for w in push_instr(drive_queue(channel), rm.play(8 * (20 + 5 * k) + k, k))]
            await write_many(env, writes)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(60)
            prediction = await check_all(env, "stop_while_waiting")
            (arm,) = prediction.arms
            env.log.info(arm.describe())
            starts = [start.sample for start in prediction.players[(1, channel)].starts]
            env.log.info(f"second run plays at samples {starts}")
            assert arm.cancelled and len(starts) == 4
            assert prediction.counters[rm.COUNT_TIMEOUT] == (0, 0)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class stop_while_waiting(TopTest):
    """STOP while a queue waits on a WAIT_BRANCH ends the wait: the pushes of the next
    run issue and play, and the instructions behind the wait are gone."""

    sequence = StopWhileWaitingSequence


class StopWordRulesSequence(TopSequence):
    async def body(self):
        rng = rng_for(42)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 400, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        stop_word = 90
        channels = [0, min(1, LAST_CHANNEL), min(2, LAST_CHANNEL)]
        aborted_tone = 2

        async def steps():
            writes = pulse_setup(rng, channels) + disc_writes(0) + disc_writes(aborted_tone)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_TIMEOUT)]
            writes += push_instr(0, rm.set_freq(8 * 16, TONE_FREQ))
            writes += push_instr(aborted_tone, rm.window(8 * 85 + 6, 100))
            writes += push_instr(0, rm.window(8 * 80 + 3, 8 * (stop_word - 80) + 5))
            writes += push_instr(0, rm.window(8 * (stop_word + 1), 8))
            writes += push_instr(0, rm.window(8 * (stop_word + 6) + 2, 8))
            # Play past the stop word and on the word after it
            writes += push_instr(drive_queue(channels[0]), rm.play(8 * (stop_word - 1) + 4, 3))
            writes += push_instr(drive_queue(channels[0]), rm.play(8 * (stop_word + 1), 0))
            # Hand off timeouts in the stop cycle and the cycle after
            writes += push_instr(drive_queue(channels[1]), rm.wait_branch(8 * 30, 1 << 1, 0, 63,
                                                                          stop_word - 20 - 30))
            writes += push_instr(drive_queue(channels[2]), rm.wait_branch(8 * 31, 1 << 1, 0, 63,
                                                                          stop_word + 1 - 20 - 31))
            # Stage illegal opcodes on two tone queues, committed four and two cycles before STOP
            for tone in (1, 3):
                writes += push_writes(tone, [0, 0, 0x66, 0])[:3]
            await write_many(env, writes)
            (start,) = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            stop = start + START_TO_WORD_0 + stop_word - 2
            await env.to_edge(stop - 5)
            accepted = await env.write_burst([(H.ETQ_QUEUE_PUSH(1, 3), 0), (H.ETQ_QUEUE_PUSH(3, 3), 0),
                                              (H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            env.log.info(f"PUSH3 in cycles {accepted[0]} and {accepted[1]}, STOP in {accepted[2]}")
            assert accepted == [stop - 4, stop - 2, stop]
            await env.cycles(100)
            await read_many(env, [H.ETQ_COUNT(H.ETQ_COUNT_TIMEOUT), H.ETQ_COUNT(H.ETQ_COUNT_ILLEGAL), H.ETQ_ERROR,
                                  H.ETQ_STATUS])
            prediction = await check_all(env, "stop_word_rules")
            run = prediction.runs[0]
            env.log.info(f"stop word {run.stop_word}")
            records = prediction.records[0] + prediction.records[aborted_tone]
            for record in records:
                env.log.info(f"window {record.describe()}")
            for arm in prediction.arms:
                env.log.info(arm.describe())
            assert run.stop_word == stop_word
            assert [(r.close, r.aborted) for r in records] == [(8 * stop_word + 7, False), (8 * stop_word + 7, True)]
            assert prediction.counters[rm.COUNT_TIMEOUT] == (1, 1)
            assert prediction.counters[rm.COUNT_ILLEGAL] == (1, 1)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class stop_word_rules(TopTest):
    """STOP at a chosen stop word S: a window ending in S closes normally, one running
    past it is ABORTED, a window issued for S + 1 gives no result, DAC words are
    zero after S, an outcome handed off in the stop cycle is delivered (TIMEOUT
    counts) and one handed off a cycle later is cancelled. An instruction that
    could first issue in the stop cycle is flushed without an error."""

    sequence = StopWordRulesSequence


class StopThenStartSequence(TopSequence):
    async def body(self):
        rng = rng_for(43)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 600, [TONE_FREQ])})
        env = self.bench(adc)
        await env.start()
        channel = LAST_CHANNEL

        async def steps():
            writes = pulse_setup(rng, [channel]) + disc_writes(0)
            writes += push_instr(0, rm.set_freq(8 * 16, TONE_FREQ))
            writes += [w for k in range(6) for w in push_instr(0, rm.window(8 * (20 + 20 * k) + k, 50))]
            writes += [w for k in range(6) for w in push_instr(drive_queue(channel), rm.play(8 * (20 + 15 * k), k % 4))]
            await write_many(env, writes)
            (start,) = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            w0 = start + START_TO_WORD_0

            # Write START while running and read TIME_LO
            await env.to_edge(w0 + 50)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.to_edge(w0 + 60)
            await env.raw_read(H.ETQ_TIME_LO)

            # Stop, start four cycles later, push in the drain
            stop = await stop_at(env, w0 + 100)
            await env.to_edge(stop + 3)
            (held,) = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            env.log.info(f"STOP accepted in cycle {stop}, START in cycle {held}")
            await env.raw_read(H.ETQ_STATUS)
            # Place the next run on its first words, so some instructions issue in the drain
            writes = push_instr(0, rm.window(5, 40))
            writes += push_instr(0, rm.window(8 * 14, 8))
            writes += push_instr(drive_queue(channel), rm.set_phase(0, 0x40000000))
            writes += push_instr(drive_queue(channel), rm.play(0, 1))
            writes += push_instr(drive_queue(channel), rm.play(8 * 10 + 3, 2))
            accepted = await env.write_burst(writes)
            env.log.info(f"next program pushed in cycles {accepted[0]} to {accepted[-1]}")
            await env.raw_read(H.ETQ_STATUS)
            await env.to_edge(stop + 64)
            await env.raw_read(H.ETQ_STATUS)

            # Read TIME_LO in the pre-roll and early in the run
            held_w0 = stop + STOP_TO_IDLE + rm.LEAD
            for offset in (-8, 2, 7):
                await env.to_edge(held_w0 + offset - 1)
                await env.raw_read(H.ETQ_TIME_LO)
            await env.until_word(80)
            prediction = await check_all(env, "stop_then_start")
            first, second = prediction.runs[:2]
            env.log.info(f"runs: W = 0 in cycles {first.w0} and {second.w0}, second held {second.held}")
            issues = [i for q in (0, drive_queue(channel)) for i in prediction.queues[q].issues if i.run is second]
            in_drain = sum(first.stopping(i.cycle) for i in issues)
            env.log.info(f"{in_drain} of {len(issues)} instructions of the next run issued in the drain")
            assert held == stop + 4 and second.held and second.w0 == held_w0
            assert len(issues) == 5 and in_drain > 0
            assert not any(i.late for i in issues)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class stop_then_start(TopTest):
    """START four cycles after STOP is held, with START_HELD, its pre-roll begins at the
    end of the drain, and W reads 0 sixteen cycles later. START while running is
    ignored. The next run's pushes, made in the drain for words from 0 on, issue
    in the drain or the pre-roll, are all on time and match the model."""

    sequence = StopThenStartSequence


class StopPushStartWithoutPollingSequence(TopSequence):
    async def body(self):
        rng = rng_for(44)
        adc = AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 600, [TONE_FREQ], amplitude=12000)})
        env = self.bench(adc)
        await env.start()
        channel = LAST_CHANNEL
        queue = drive_queue(channel)

        async def steps():
            writes = pulse_setup(rng, [channel]) + disc_writes(0, thr0=-(1 << 47))
            writes += entry_writes(3, 1, 1, {channel: 1})
            writes += push_instr(0, rm.set_freq(8 * 16, TONE_FREQ))
            writes += push_instr(0, rm.window(8 * 40, 8 * 10 + 1))
            # Arm a taken branch whose skip of five finds one instruction
            writes += push_instr(queue, rm.wait_branch(8 * 30, 1, 0, 63, 200, skip=5))
            writes += push_instr(queue, rm.play(8 * 100, 0))
            await write_many(env, writes)
            (start,) = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            w0 = start + START_TO_WORD_0

            # Stage a partial push, which STOP sets to zero
            await env.to_edge(w0 + 120)
            await env.write_burst(push_writes(queue, [8 * 20 + 5, 0])[:2])
            program = [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)]
            program += [(H.ETQ_QUEUE_PUSH(queue, 2), H.ETQ_INSTR_CONTROL(H.ETQ_OP_PLAY, 0, 0)),
                        (H.ETQ_QUEUE_PUSH(queue, 3), 2)]
            for k in range(4):
                program += push_instr(queue, rm.play(8 * (30 + 6 * k) + k, k))
            program += push_instr(0, rm.window(8 * 30 + 1, 20))
            program += [(H.ETQ_CTRL, H.ETQ_CTRL_START)]
            accepted = await env.write_burst(program)
            env.log.info(f"STOP in cycle {accepted[0]}, first push word in {accepted[1]}, START in {accepted[-1]}")
            await read_many(env, [H.ETQ_STATUS, H.ETQ_QUEUE_LEVEL(queue)])
            await env.until_word(90)
            prediction = await check_all(env, "stop_push_start_without_polling")
            second = prediction.runs[1]
            plays = [(s.sample, s.source) for s in prediction.players[(1, channel)].starts]
            env.log.info(f"next run plays {plays}")
            # The zeroed staging makes a PLAY on sample 0, which is on time while draining
            assert accepted[1] == accepted[0] + 2
            assert second.held and len(plays) == 5 and plays[0][0] == 0
            assert prediction.counters[rm.COUNT_LATE] == (0, 0)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class stop_push_start_without_polling(TopTest):
    """STOP, a new program and START written back to back: the flush takes the partial
    push and a pending skip count with it once, and everything pushed after STOP
    is kept and issued."""

    sequence = StopPushStartWithoutPollingSequence


class QueueStreamingSequence(TopSequence):
    async def body(self):
        rng = rng_for(45)
        env = self.bench()
        await env.start()
        channel = LAST_CHANNEL
        queue = drive_queue(channel)
        preload = H.ETQ_QUEUE_DEPTH - 9
        streamed = 120

        def instr(k):
            # Place one per word up to the depth, then space them wider than pushes arrive
            depth = H.ETQ_QUEUE_DEPTH
            word = 16 + k if k < depth else 16 + depth + 9 * (k - depth)
            if k % 3 == 2:
                return rm.set_phase(8 * word + k % 8, int(rng.integers(1 << 32)))
            return rm.play(8 * word + k % 8, k % 4)

        async def steps():
            writes = pulse_setup(rng, [channel], length=6)
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_LATE | H.ETQ_ERR_QUEUE_FULL)]
            writes += [w for k in range(preload) for w in push_instr(queue, instr(k))]
            await env.write_burst(writes)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue)])
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            accepted = await env.write_burst([w for k in range(preload, preload + streamed)
                                              for w in push_instr(queue, instr(k))])
            env.log.info(f"{streamed} instructions pushed in cycles {accepted[0]} to {accepted[-1]},"
                         f" one every {(accepted[-1] - accepted[0]) / (streamed - 1):.1f} cycles")
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue), H.ETQ_COUNT(H.ETQ_COUNT_LATE), H.ETQ_ERROR])
            await env.until_word(instr(preload + streamed - 1).word + 10)
            prediction = await check_all(env, "queue_streaming")
            issues = prediction.queues[queue].issues
            run = prediction.runs[0]
            words = [i.cycle - run.w0 for i in issues]
            env.log.info(f"{len(issues)} instructions issued from word {words[0]} to {words[-1]}")
            assert len(issues) == preload + streamed and not any(i.late for i in issues)
            assert prediction.counters[rm.COUNT_LATE] == (0, 0)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class queue_streaming(TopTest):
    """A queue issues one instruction per word for 256 words while software pushes
    continuously behind it: no instruction is late."""

    sequence = QueueStreamingSequence
