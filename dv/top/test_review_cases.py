"""Corner cases of the queues, the boxcar at STOP and the player's envelope reads."""

import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from model.script import Script
from model.stimulus import AdcStimulus
from test_coverage_gaps import run_program
from test_feedback_lib import ArmPlan, Bench, check_plan, single_tone_table
from test_windows_short import (Program, check_records, load, noise, program_settings, rng_for,
                                write_at, write_delay)
from env import verify
from windows_lib import BUILD

LAST_TONE = BUILD.n_tones - 1
ARM_CHANNEL = 1
ARM_TONE = 2


def started(prediction, channel):
    return sorted(start.sample for start in prediction.players[(0, channel)].starts)


def clear_and_push(channel, instructions):
    """Timed action: CLEAR the channel's queue, then push the instructions."""
    async def action(env):
        s = Script(BUILD)
        s.write(rm.queue_addr(rm.DRIVE_QUEUE_FIRST + channel, rm.QUEUE_CLEAR), 1)
        for instr in instructions:
            s.push_drive(channel, instr)
        env.log.info(f"channel {channel}: CLEAR and {len(instructions)} pushes in cycle {env.cycle}")
        await env.perform(s)
    return action


def clear_only(channel):
    async def action(env):
        s = Script(BUILD)
        s.write(rm.queue_addr(rm.DRIVE_QUEUE_FIRST + channel, rm.QUEUE_CLEAR), 1)
        env.log.info(f"channel {channel}: CLEAR in cycle {env.cycle}")
        await env.perform(s)
    return action


def push_only(channel, instructions):
    async def action(env):
        s = Script(BUILD)
        for instr in instructions:
            s.push_drive(channel, instr)
        env.log.info(f"channel {channel}: {len(instructions)} pushes in cycle {env.cycle}")
        await env.perform(s)
    return action


def read_level(channel):
    """Timed action: read LEVEL of the channel's queue, checked against the model by verify."""
    async def action(env):
        value, _ = await env.read(rm.queue_addr(rm.DRIVE_QUEUE_FIRST + channel, rm.QUEUE_LEVEL))
        env.log.info(f"channel {channel}: LEVEL reads {value} in cycle {env.cycle}")
    return action


def taken_arm_bench(seed, skip, close_word):
    """Bench whose channel 1 waits on tone 2, which reads 1 in a window closing in
    `close_word`, so that entry 2 is taken and starts channel 2."""
    bench = Bench(BUILD, seed, table=False)
    single_tone_table(bench)
    bench.window(ARM_TONE, 8 * close_word + 1, 6, state=1)
    arm = bench.arm(ArmPlan(ARM_CHANNEL, 8 * 38 + 1, (ARM_TONE,), first=0, last=15, skip=skip),
                    timeout_margin=20)
    return bench, arm


# Queue CLEAR against a wait and its skip

class ClearWhileWaitingSequence(TopSequence):
    async def body(self):
        close_word = 80
        bench, arm = taken_arm_bench(1101, 2, close_word)
        # Discarded by the CLEAR before the outcome returns
        bench.drive[ARM_CHANNEL] += [rm.play(8 * 110, 0), rm.play(8 * 112, 1), rm.play(8 * 114, 2)]
        pushed = [rm.play(8 * 140 + 3, 0), rm.play(8 * 142 + 5, 1), rm.play(8 * 144 + 7, 2)]
        bench.at(45, clear_and_push(ARM_CHANNEL, pushed))
        for word in (44, 95, 110, 130):
            bench.at(word, read_level(ARM_CHANNEL))
        env, prediction = await run_program(self, bench, "clear_while_waiting", end_word=200)
        problems = check_plan(env, bench, prediction)
        plays = started(prediction, ARM_CHANNEL)
        env.log.info(f"arm entry {arm.entry}, resume word {bench.resume_word(arm)},"
                     f" channel {ARM_CHANNEL} plays on samples {plays}")
        assert not problems, f"{len(problems)} waits resolve otherwise than planned"
        assert arm.entry is not None and bench.resume_word(arm) > 90
        assert plays == [pushed[2].sample], "the model does not skip the first two pushes after the CLEAR"


@pyuvm.test()
class clear_while_waiting(TopTest):
    """CLEAR of a drive queue that waits on a WAIT_BRANCH with a skip of 2, followed by
    three pushes before the outcome. The branch is taken, so the first two pushes after
    the CLEAR are skipped and only the third plays."""

    sequence = ClearWhileWaitingSequence


class ClearKeepsSkipDebtSequence(TopSequence):
    async def body(self):
        close_word = 40
        bench, arm = taken_arm_bench(1102, 5, close_word)
        bench.drive[ARM_CHANNEL] += [rm.play(8 * 130, 0)]
        pushed = [rm.play(8 * (180 + 2 * k) + k, k % 4) for k in range(5)]
        bench.at(70, clear_only(ARM_CHANNEL))
        bench.at(75, push_only(ARM_CHANNEL, pushed))
        for word in (65, 72, 120, 200):
            bench.at(word, read_level(ARM_CHANNEL))
        env, prediction = await run_program(self, bench, "clear_keeps_skip_debt", end_word=230)
        problems = check_plan(env, bench, prediction)
        plays = started(prediction, ARM_CHANNEL)
        env.log.info(f"arm entry {arm.entry}, resume word {bench.resume_word(arm)},"
                     f" channel {ARM_CHANNEL} plays on samples {plays}")
        assert not problems, f"{len(problems)} waits resolve otherwise than planned"
        assert plays == [pushed[4].sample], "the model does not carry the skip through the CLEAR"
        assert prediction.counters[rm.COUNT_LATE] == (0, 0), "a push came too late for its word"


@pyuvm.test()
class clear_keeps_skip_debt(TopTest):
    """A taken WAIT_BRANCH with a skip of 5 finds one instruction behind it, so four skips
    remain. A CLEAR after the outcome keeps them, and of five later pushes only the
    fifth plays."""

    sequence = ClearKeepsSkipDebtSequence


# Boxcar at the stop word

class StopBeforeACutSequence(TopSequence):
    async def body(self):
        rng = rng_for(1103)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 160))
        env = self.bench(adc)
        await env.start()
        stop_word = 90

        async def steps():
            s = Script(BUILD)
            cut = Program(0)
            cut.set_freq(0, int(rng.integers(1 << 32)))
            # A nine-sample window cut by a start on sample 0 of the next word, twice
            for word in (stop_word - 2, stop_word):
                cut.window(8 * word, 9)
                cut.window(8 * (word + 1), 4)
            cut.integrated = [(8 * (stop_word - 2), 8), (8 * (stop_word - 1), 4), (8 * stop_word, 8)]
            edge = Program(LAST_TONE)
            edge.set_freq(0, int(rng.integers(1 << 32)))
            edge.window(8 * (stop_word - 3) + 7, 2)
            edge.window(8 * (stop_word - 1) + 7, 1)
            edge.window(8 * stop_word + 7, 65536)
            edge.integrated = [(8 * (stop_word - 3) + 7, 2), (8 * (stop_word - 1) + 7, 1), (8 * stop_word + 7, 1)]
            programs = [cut, edge] if LAST_TONE != 0 else [cut]
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            await load(env, s)
            delay = await write_delay(env)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]
            stop = await write_at(env, run.cycle_of_word(stop_word) - 2, rm.REG_CTRL, rm.CTRL_STOP, delay)
            env.log.info(f"write delay {delay} cycles, STOP accepted in cycle {stop}, W = {stop - run.w0}")
            prediction = await verify(env, "stop_before_a_cut")
            assert prediction.runs[0].stop_word == stop_word, f"stop word {prediction.runs[0].stop_word}"
            base = 8 * stop_word
            check_records(env.log, prediction, 0,
                          [(base - 16, base - 9, "T"), (base - 8, base - 5, ""), (base, base + 7, "A")])
            if LAST_TONE != 0:
                check_records(env.log, prediction, LAST_TONE,
                              [(base - 17, base - 16, ""), (base - 1, base - 1, ""), (base + 7, base + 7, "A")])

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class stop_before_a_cut(TopTest):
    """A window on offset 0 of the stop word that a start on sample 0 of the next word
    would truncate ends ABORTED, not TRUNCATED, and counts no overlap. One that starts
    on offset 7 of the stop word with 65,536 samples ends ABORTED after one sample."""

    sequence = StopBeforeACutSequence


# Player envelope reads

class EnvelopeWrapSequence(TopSequence):
    async def body(self):
        channel = ARM_CHANNEL
        bench = Bench(BUILD, 1104, table=False)
        # Waveform 0 starts on envelope sample 4080 and runs on through sample 0
        bench.waves[(channel, 0)] = (255, 64)
        bench.waves[(channel, 1)] = (1, 1)
        bench.waves[(channel, 2)] = (2, 24)
        tail = [((3000 + 500 * k) * (-1) ** k, 700 * k - 5000) for k in range(16)]
        plays = [rm.play(8 * 40 + 7, 0), rm.play(8 * 50 + 7, 1), rm.play(8 * 51, 2),
                 rm.play(8 * 60 + 7, 2), rm.play(8 * 61, 1), rm.play(8 * 70, 2), rm.play(8 * 70 + 7, 1)]
        bench.drive[channel] += plays
        base_script = bench.script

        def script():
            s = base_script()
            s.envelope(channel, tail, first=4080)
            return s

        bench.script = script
        env, prediction = await run_program(self, bench, "envelope_wrap", end_word=120)
        plays_seen = started(prediction, channel)
        illegal = prediction.counters[rm.COUNT_ILLEGAL]
        env.log.info(f"channel {channel}: model starts on samples {plays_seen}, ILLEGAL {illegal}")
        assert plays_seen == [p.sample for p in plays[:-1]], "the model plays otherwise than planned"
        assert illegal == (1, 1)


@pyuvm.test()
class envelope_wrap(TopTest):
    """A 64-sample waveform that starts on envelope sample 4080 wraps to sample 0. A
    one-sample pulse on offset 7 is followed by a pulse on sample 0 of the next word, a
    pulse on offset 7 is cut after one sample by one on the next word's sample 0, and a
    second PLAY in one word is dropped with ILLEGAL."""

    sequence = EnvelopeWrapSequence


# Player read slots under dense starts

class DensePlayOffsetsSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 1105, table=False)
        rng = bench.rng
        channels = list(range(min(4, BUILD.n_drive)))
        longest = {0: 56, 1: 56, 2: 40, 3: 24}
        plays = {}
        for channel in channels:
            for wave in range(4):
                length = int(rng.choice([1, 8, 9, 16, 17, 24, 33, longest[wave], int(rng.integers(1, longest[wave] + 1))]))
                bench.waves[(channel, wave)] = (wave, min(length, longest[wave]))
            word = 40
            plays[channel] = []
            while word < 240:
                plays[channel].append(rm.play(8 * word + int(rng.integers(8)), int(rng.integers(4))))
                word += int(rng.choice([1, 1, 1, 2, 3]))
            bench.drive[channel] += plays[channel]
        env, prediction = await run_program(self, bench, "dense_play_offsets", end_word=280)
        for channel in channels:
            seen = started(prediction, channel)
            env.log.info(f"channel {channel}: {len(seen)} starts, waves {[bench.waves[(channel, w)] for w in range(4)]}")
            assert seen == [p.sample for p in plays[channel]], f"channel {channel}: the model drops a PLAY"
        assert prediction.counters[rm.COUNT_LATE] == (0, 0)


@pyuvm.test()
class dense_play_offsets(TopTest):
    """PLAYs on consecutive words and one or two words apart at random offsets, with
    waveforms of 1 to 56 samples, so that pulses cut each other at every offset pair and
    word 0 reads take the early slot. Every DAC sample matches the model."""

    sequence = DensePlayOffsetsSequence


# Collisions of outcomes handed off at the STOP

COLLIDE_TONE = 3
COLLIDE_CHANNEL = 2


async def run_to_stop(sequence, bench, name, stop_word, end_word):
    """Load a bench program, start, write STOP so that `stop_word` is the stop word, and
    check every port and counter against the model."""
    env = sequence.bench(bench.adc())
    await env.start()
    script = bench.script()
    writes = sum(1 for op in script.ops if op[0] == "write")

    async def steps():
        env.log.info(f"{name}: {writes} setup writes, {len(bench.arms)} waits, stop word {stop_word}")
        await env.perform(script)
        delay = await write_delay(env)
        await env.write(rm.REG_CTRL, rm.CTRL_START)
        run = env.timebase.runs[-1]
        stop = await write_at(env, run.cycle_of_word(stop_word) - 2, rm.REG_CTRL, rm.CTRL_STOP, delay)
        env.log.info(f"{name}: STOP accepted in cycle {stop}, W = {stop - run.w0}")
        return await verify(env, name)

    return env, await env.run(steps(), max_cycles=4 * writes + end_word + rm.STOP_DRAIN + 3000)


def colliding_arms(bench, arms):
    """Arms on channels 0 and 1 that wait on one tone and start channel 2 through entries 0
    and 1, so two taken arms meet on one word."""
    bench.set_entry(0, 1 << COLLIDE_TONE, 1 << COLLIDE_TONE, {COLLIDE_CHANNEL: 1})
    bench.set_entry(1, 1 << COLLIDE_TONE, 1 << COLLIDE_TONE, {COLLIDE_CHANNEL: 2})
    bench.window(COLLIDE_TONE, 8 * 70 + 1, 6, state=1)
    return [bench.arm(ArmPlan(channel, 8 * 60 + 1 + channel, (COLLIDE_TONE,), first=channel, last=channel),
                      timeout_margin=20) for channel in range(arms)]


class ArmCollisionAtStopSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 1106, table=False)
        arms = colliding_arms(bench, 2)
        handoff = bench.resume_word(arms[0])
        env, prediction = await run_to_stop(self, bench, "arm_collision_at_stop", handoff, handoff + 80)
        assert prediction.runs[0].stop_word == handoff


@pyuvm.test()
class arm_collision_at_stop(TopTest):
    """Two taken arms start channel 2 on one word, and their hand-off cycle is the stop
    cycle. The start word lies after the stop word, so nothing plays, and COLLISION
    must agree with the model."""

    sequence = ArmCollisionAtStopSequence


class PlayCollisionBeforeStopSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 1107, table=False)
        arm = colliding_arms(bench, 1)[0]
        handoff = bench.resume_word(arm)
        bench.drive[COLLIDE_CHANNEL].append(rm.play(8 * (arm.word + rm.FEEDBACK_LATENCY) + 3, 0))
        env, prediction = await run_to_stop(self, bench, "play_collision_before_stop", handoff + 1, handoff + 80)
        assert prediction.runs[0].stop_word == handoff + 1


@pyuvm.test()
class play_collision_before_stop(TopTest):
    """A taken arm starts channel 2 on the word of a PLAY of that channel, with the
    hand-off one cycle before the stop cycle. Both starts lie after the stop word, so
    nothing plays, and COLLISION must agree with the model."""

    sequence = PlayCollisionBeforeStopSequence


class CollisionBoundarySequence(TopSequence):
    """Stop so that the colliding starts fall on the stop word or on a later word."""

    kind = "arms"
    stop_after_start = 0
    collisions = 1

    async def body(self):
        bench = Bench(BUILD, 1108, table=False)
        if self.kind == "arms":
            arm = colliding_arms(bench, 2)[0]
        else:
            arm = colliding_arms(bench, 1)[0]
            bench.drive[COLLIDE_CHANNEL].append(rm.play(8 * (arm.word + rm.FEEDBACK_LATENCY) + 3, 0))
        start_word = arm.word + rm.FEEDBACK_LATENCY
        stop_word = start_word + self.stop_after_start
        name = f"collision_{self.kind}_{self.stop_after_start}"
        env, prediction = await run_to_stop(self, bench, name, stop_word, stop_word + 80)
        env.log.info(f"{name}: start word {start_word}, model COLLISION "
                     f"{prediction.counters[rm.COUNT_COLLISION]}")
        assert prediction.runs[0].stop_word == stop_word
        # Keep the scenario on the boundary it was written for
        assert prediction.counters[rm.COUNT_COLLISION] == (self.collisions, self.collisions)


class ArmsOnStopWordSequence(CollisionBoundarySequence):
    kind, stop_after_start, collisions = "arms", 0, 1


class ArmsAfterStopWordSequence(CollisionBoundarySequence):
    kind, stop_after_start, collisions = "arms", -1, 0


class PlayOnStopWordSequence(CollisionBoundarySequence):
    kind, stop_after_start, collisions = "play", 0, 1


class PlayAfterStopWordSequence(CollisionBoundarySequence):
    kind, stop_after_start, collisions = "play", -1, 0


@pyuvm.test()
class collision_arms_on_stop_word(TopTest):
    """Two taken arms start channel 2 on the stop word itself, so the collision counts."""

    sequence = ArmsOnStopWordSequence


@pyuvm.test()
class collision_arms_after_stop_word(TopTest):
    """Two taken arms start channel 2 on the word after the stop word, so nothing counts."""

    sequence = ArmsAfterStopWordSequence


@pyuvm.test()
class collision_play_on_stop_word(TopTest):
    """A feedback start meets a PLAY on the stop word itself, so the collision counts."""

    sequence = PlayOnStopWordSequence


@pyuvm.test()
class collision_play_after_stop_word(TopTest):
    """A feedback start meets a PLAY on the word after the stop word, so nothing counts."""

    sequence = PlayAfterStopWordSequence


# Longest windows at both ends of a word

class LongestWindowsSequence(TopSequence):
    async def body(self):
        rng = rng_for(1108)
        first = 20
        span_words = 65536 // 8
        end_word = first + span_words + 2
        adc = AdcStimulus(BUILD.n_lines, noise(rng, end_word + 60))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            seven = Program(0)
            seven.set_freq(0, int(rng.integers(1 << 32)))
            seven.window(8 * first + 7, 65536)
            seven.window(8 * first + 7 + 65536, 1)
            zero = Program(LAST_TONE)
            zero.set_freq(0, int(rng.integers(1 << 32)))
            zero.window(8 * first, 65536)
            zero.window(8 * first + 65536, 1)
            programs = [seven, zero] if LAST_TONE != 0 else [seven]
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            env.log.info(f"longest_windows: started, running to word {end_word}")
            await env.until_word(end_word)
            prediction = await verify(env, "longest_windows")
            base = 8 * first
            check_records(env.log, prediction, 0,
                          [(base + 7, base + 7 + 65535, ""), (base + 7 + 65536, base + 7 + 65536, "")])
            if LAST_TONE != 0:
                check_records(env.log, prediction, LAST_TONE,
                              [(base, base + 65535, ""), (base + 65536, base + 65536, "")])

        await env.run(steps(), max_cycles=end_word + 20000)


@pyuvm.test()
class longest_windows(TopTest):
    """A 65,536-sample window on offset 7 ends on offset 6 of the word 8,192 words later,
    and one on offset 0 ends on offset 7 of the word before that. A one-sample window on
    the next sample follows each back to back without truncation."""

    sequence = LongestWindowsSequence


# Staging filled from empty under a stall

class StagingFullFromEmptySequence(TopSequence):
    async def body(self):
        rng = rng_for(1109)
        first, windows, release = 20, 40, 90
        adc = AdcStimulus(BUILD.n_lines, noise(rng, first + windows + 120))
        env = self.bench(adc)
        await env.start()
        stall = {"until": None}

        def pauses():
            while True:
                until = stall["until"]
                yield until is None or env.edge() + 1 < until

        env.stream.set_pause_generator(pauses())

        async def steps():
            s = Script(BUILD)
            program = Program(0)
            program.set_freq(0, int(rng.integers(1 << 32)))
            for k in range(windows):
                program.window(8 * (first + k), 8)
            program_settings(s, rng, adc, [program])
            program.push(s)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]
            stall["until"] = run.cycle_of_word(release)
            env.log.info(f"staging_full_from_empty: tready low up to cycle {stall['until']}")
            await env.until_word(release + 40)
            drop, _ = await env.read(rm.REG_COUNT_BASE + 4 * rm.COUNT_DROP)
            prediction = await verify(env, "staging_full_from_empty")
            received = sum(1 for r in prediction.records[0] if r.observed is not None)
            env.log.info(f"tone 0: {received} records received and DROP {drop} of {windows} windows")
            assert received + drop == windows, "a window gave neither a record nor a counted drop"
            assert drop > 0, "the stall filled no staging"

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class staging_full_from_empty(TopTest):
    """tready is low from START until 40 one-word windows of one tone have closed. The
    tone's staging fills from empty, every later record is dropped and counted, and each
    window gives one record or one drop."""

    sequence = StagingFullFromEmptySequence
