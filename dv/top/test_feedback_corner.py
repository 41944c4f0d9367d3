"""Branch path corner cases at the ports of etq_top."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from base_test import TopSequence, TopTest
from model import regmap as rm
from test_feedback_lib import (BUILD, RESUME, ArmPlan, Bench, DesignError, check_plan, edge, measure,
                               report, run_bench, single_tone_table)

N = BUILD.n_drive


def check(env, problems, failures):
    for failure in failures:
        env.log.error(failure)
    assert not problems, f"{len(problems)} waits resolve otherwise than the program plans"
    assert not failures, f"{len(failures)} failures"


async def counter(env, index):
    value, resp = await env.read(rm.REG_COUNT_BASE + 4 * index)
    assert resp == rm.RESP_OKAY
    return value


async def expect_counter(env, prediction, index, intended):
    """Read a counter and hold it to the model, and the model to the program's intent."""
    value = await counter(env, index)
    low, high = prediction.counters[index]
    env.log.info(f"COUNT {rm.COUNT_NAMES[index]} reads {value}, model {low}..{high}, program intends {intended}")
    assert (low, high) == (intended, intended), f"model {rm.COUNT_NAMES[index]} {low}..{high}, intended {intended}"
    assert value == intended, f"{rm.COUNT_NAMES[index]} reads {value}, expected {intended}"


class StreamStallAtDecisionSequence(TopSequence):
    async def body(self):
        dut = self.dut
        bench = Bench(BUILD, 501, table=False)
        single_tone_table(bench)
        rng = bench.rng
        tone_a, tone_b, tone_c = 1, 2, 3
        close = 60
        # Each word carries a window of every tone, tone a only from its arm's close on,
        # since that arm counts the first result after the wait
        for word in range(close - 10, close + 13):
            if word >= close:
                bench.window(tone_a, 8 * word, 2, state=1 if word == close else None)
            bench.window(tone_b, 8 * word + 2, 3, state=1 if word == close - 10 else None)
            bench.window(tone_c, 8 * word + 5, 3)
        arm_a = bench.arm(ArmPlan(0, 8 * 40 + 3, (tone_a,), first=tone_a, last=tone_a, timeout=100))
        arm_b = bench.arm(ArmPlan(2, 8 * 40 + 6, (tone_b,), first=tone_b, last=tone_b, timeout=100))
        stall = (close - 15, close + 40)
        ready = []

        async def watch(env):
            async def monitor():
                while True:
                    await RisingEdge(dut.i_clk)
                    ready.append((env.cycle, int(dut.i_res_tready.value)))
            cocotb.start_soon(monitor())

        async def pause(env):
            env.stream.pause = True

        async def resume(env):
            env.stream.pause = False

        bench.at(0, watch)
        bench.at(stall[0], pause)
        bench.at(stall[1], resume)
        env, prediction = await run_bench(self, bench, "stream_stall_at_decision", end_word=close + 100)
        problems = check_plan(env, bench, prediction)
        figures, _ = measure(env, prediction)
        failures = report(env, figures, "stream_stall_at_decision")
        run = prediction.runs[0]
        low = [cycle for cycle, value in ready if value == 0]
        first_low, last_low = min(low) - run.w0, max(low) - run.w0
        for arm in (arm_a, arm_b):
            handoff = arm.word + rm.HANDOFF
            env.log.info(f"arm ch {arm.channel}: close word {arm.word}, hand-off word {handoff},"
                         f" i_res_tready low from word {first_low} to {last_low}")
            if not (first_low < arm.word and last_low > handoff):
                raise DesignError(f"the stall does not span arm ch {arm.channel}'s decision")
        # The scoreboard has matched every received record to its window
        for tone in (tone_a, tone_b, tone_c):
            records = prediction.records[tone]
            arrived = [r.number for r in records if r.observed is not None]
            env.log.info(f"tone {tone}: {len(arrived)} of {len(records)} records received, window numbers {arrived}")
        env.log.info(f"DROP counter reads {await counter(env, rm.COUNT_DROP)}")
        assert len(figures) == 2, f"{len(figures)} conditional pulses measured, 2 planned"
        check(env, problems, failures)


@pyuvm.test()
class stream_stall_at_decision(TopTest):
    """The result stream stalls from before the close until after the hand-off. The
    conditional pulses still leave at W + 32 and the results wait or are dropped."""

    sequence = StreamStallAtDecisionSequence


class DeadlineWordSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 502, table=False)
        single_tone_table(bench)
        rng = bench.rng
        # Wait word, timeout, words past the deadline, tone and waiting channel
        cases = [(40, 20, 0, 1, 0), (40, 20, 1, 3, 2), (120, 0, 0, 0, 3), (120, 0, 1, 2, 1)]
        plans = []
        for word, timeout, late_by, tone, channel in cases:
            deadline = word + timeout
            close = 8 * (deadline + late_by) + (0 if late_by else 7)
            arm_sample = 8 * word + int(rng.integers(4))
            bench.window(tone, close, 1, state=1)
            arm = bench.arm(ArmPlan(channel, arm_sample, (tone,), first=tone, last=tone, timeout=timeout))
            arm.tags["case"] = f"timeout {timeout}, window closing {'a word after' if late_by else 'on'} the deadline"
            if arm.timed_out != bool(late_by):
                raise DesignError(f"{arm.describe()} does not resolve as intended")
            play = rm.play(8 * (deadline + RESUME) + int(rng.integers(8)), int(rng.integers(4)))
            bench.drive[channel].append(play)
            plans.append((arm, play, deadline))

        async def enable_irq(env):
            await env.write(rm.REG_IRQ_ENABLE, 1 << rm.ERR_TIMEOUT)

        bench.at(0, enable_irq)
        env, prediction = await run_bench(self, bench, "deadline_word", end_word=220)
        problems = check_plan(env, bench, prediction)
        figures, _ = measure(env, prediction)
        failures = report(env, figures, "deadline_word")
        run = prediction.runs[0]
        for arm, play, deadline in plans:
            model = arm.tags.get("model")
            seen = edge(env, prediction, arm.channel, play.sample, run.cycle_of_word(deadline))
            env.log.info(f"{arm.tags['case']}: {model.describe() if model else 'no model arm'};"
                         f" next PLAY {play.describe()} first on the DAC at {seen[0]}.{seen[1]}")
            if seen != (play.word, play.offset):
                failures.append(f"{arm.tags['case']}: PLAY at {play.word}.{play.offset} seen at {seen}")
        await expect_counter(env, prediction, rm.COUNT_TIMEOUT, 2)
        await expect_counter(env, prediction, rm.COUNT_LATE, 0)
        error, _ = await env.read(rm.REG_ERROR)
        env.log.info(f"ERROR reads {error:#05x}, o_irq is {env.irq[-1]}")
        assert error >> rm.ERR_TIMEOUT & 1, "TIMEOUT is not set in ERROR"
        assert env.irq[-1] == 1, "o_irq is low with TIMEOUT set and enabled"
        assert len(figures) == 2, f"{len(figures)} conditional pulses measured, 2 planned"
        check(env, problems, failures)


@pyuvm.test()
class deadline_word(TopTest):
    """Satisfied on the deadline word is taken. Satisfied a word later is a timeout, with
    no pulse, TIMEOUT sticky and counted, and the queue resuming at deadline + 36."""

    sequence = DeadlineWordSequence


class ActiveResetEveryQubitSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 503, table=False)
        single_tone_table(bench)
        rng = bench.rng
        n = BUILD.n_tones
        rounds = [[1] * n, [0] * n] + [[int(v) for v in rng.integers(0, 2, n)] for _ in range(3)]
        word = 40
        arms = []
        for index, states in enumerate(rounds):
            staggered = index == len(rounds) - 1
            for tone, state in enumerate(states):
                if staggered:
                    bench.place(tone, 8, 8 * (word + 1), gap=int(rng.integers(4)))
                    bench.tone_windows[tone][-1].state = state
                else:
                    # One-sample windows at their tone's own offset close together on every line
                    bench.window(tone, 8 * (word + 2) + tone % BUILD.tones_per_line, 1, state=state)
            for channel in range(N):
                arm = bench.arm(ArmPlan(channel, 8 * word + int(rng.integers(8)), (channel % n,),
                                        first=channel % n, last=channel % n), timeout_margin=int(rng.integers(0, 40)))
                arm.tags["round"] = index
                arms.append(arm)
            word = max(a.word for a in arms) + 40
        env, prediction = await run_bench(self, bench, "active_reset_every_qubit")
        problems = check_plan(env, bench, prediction)
        figures, _ = measure(env, prediction)
        failures = report(env, figures, "active_reset_every_qubit")
        for index in range(len(rounds)):
            mine = [f for f in figures if f.arm.satisfied_word in {a.word for a in arms if a.tags["round"] == index}]
            words = sorted({a.word for a in arms if a.tags["round"] == index})
            env.log.info(f"round {index}: states {rounds[index]}, close words {words},"
                         f" resets on channels {sorted(f.channel for f in mine)}")
        taken = sum(1 for a in arms if a.entry is not None)
        assert len(figures) == taken, f"{len(figures)} resets measured, {taken} planned"
        assert all(f.channel == f.arm.channel for f in figures), "a reset left on another channel"
        check(env, problems, failures)


@pyuvm.test()
class active_reset_every_qubit(TopTest):
    """One arm per drive queue, each on its own tone, resets its own channel when its
    tone reads 1: all tones closing in one word, and closing in turn."""

    sequence = ActiveResetEveryQubitSequence


class QecSyndromeSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 504, table=False)
        rng = bench.rng
        syndrome = [2, 9, 13] if BUILD.n_tones == 16 else [0, 1, 3]
        mask = sum(1 << t for t in syndrome)
        first = 10
        for pattern in range(1, 8):
            value = sum(1 << t for bit, t in enumerate(syndrome) if pattern >> bit & 1)
            channels = {(5 * pattern + 3 * k) % N for k in range(1 + pattern % 3)}
            bench.set_entry(first + pattern, mask, value, {c: int(rng.integers(4)) for c in channels})
        word = 40
        order = [int(p) for p in rng.permutation(8)] * 2
        for pattern in order:
            for bit, tone in enumerate(syndrome):
                bench.place(tone, int(rng.choice([1, 8, 16, 40])), 8 * (word + 1), gap=int(rng.integers(6)))
                bench.tone_windows[tone][-1].state = pattern >> bit & 1
            arm = bench.arm(ArmPlan(int(rng.integers(N)), 8 * word + int(rng.integers(8)), tuple(syndrome),
                                    first=first, last=first + 7), timeout_margin=int(rng.integers(0, 40)))
            arm.tags["pattern"] = pattern
            if (arm.entry is None) != (pattern == 0):
                raise DesignError(f"pattern {pattern} resolves to entry {arm.entry}")
            word = arm.word + 40
        env, prediction = await run_bench(self, bench, "qec_syndrome")
        problems = check_plan(env, bench, prediction)
        figures, _ = measure(env, prediction)
        failures = report(env, figures, "qec_syndrome")
        for plan in bench.arms:
            channels = sorted(f.channel for f in figures if f.arm is plan.tags.get("model"))
            env.log.info(f"syndrome {plan.tags['pattern']:03b}: entry {plan.entry}, corrections on {channels}")
        planned = sum(len(bench.table[a.entry].actions) for a in bench.arms if a.entry is not None)
        assert len(figures) == planned, f"{len(figures)} corrections measured, {planned} planned"
        assert max(len(bench.table[a.entry].actions) for a in bench.arms if a.entry is not None) >= 2
        check(env, problems, failures)


@pyuvm.test()
class qec_syndrome(TopTest):
    """A branch on several syndrome tones whose entry starts corrections on several
    channels at once, over every syndrome pattern."""

    sequence = QecSyndromeSequence


class FeedbackBeatsPlaySequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 505, table=False)
        single_tone_table(bench)
        rng = bench.rng
        tone = 1
        target = tone % N
        word = 40
        rounds = [("same sample", 0, 0), ("same word, offset 5", 0, 5), ("word before", -1, 7), ("word after", 1, 2)]
        plans = []
        for name, shift, offset in rounds:
            bench.window(tone, 8 * (word + 3) + int(rng.integers(8)), 4, state=1)
            arm = bench.arm(ArmPlan(0 if target != 0 else 2, 8 * word + int(rng.integers(8)), (tone,),
                                    first=tone, last=tone), timeout_margin=10)
            play = rm.play(8 * (arm.word + rm.FEEDBACK_LATENCY + shift) + offset, int(rng.integers(4)))
            bench.drive[target].append(play)
            plans.append((name, arm, play))
            word = arm.word + 40
        env, prediction = await run_bench(self, bench, "feedback_beats_play")
        problems = check_plan(env, bench, prediction)
        figures, skipped = measure(env, prediction, strict=False)
        failures = report(env, figures, "feedback_beats_play")
        for note in skipped:
            env.log.info(f"not measured: {note}")
        dropped = {(start.channel, start.sample, start.source) for _, start in prediction.dropped_starts}
        for name, arm, play in plans:
            lost = (target, play.sample, "play") in dropped
            env.log.info(f"{name}: feedback on word {arm.word + rm.FEEDBACK_LATENCY}, PLAY {play.describe()}"
                         f" {'dropped' if lost else 'kept'} by the model")
            if lost != (play.word == arm.word + rm.FEEDBACK_LATENCY):
                problems.append(f"{name}: the model {'drops' if lost else 'keeps'} the PLAY")
        await expect_counter(env, prediction, rm.COUNT_COLLISION, 2)
        assert len(figures) == 3, f"{len(figures)} feedback starts measured, 3 planned"
        check(env, problems, failures)


@pyuvm.test()
class feedback_beats_play(TopTest):
    """A feedback start and a PLAY of the channel's own queue on one word: the feedback
    pulse plays and the PLAY is dropped as a collision. PLAYs on the words before and
    after do not collide."""

    sequence = FeedbackBeatsPlaySequence


async def arms_on_one_channel(sequence, name, seed, rounds):
    """Rounds of taken arms that all start one channel on one word."""
    bench = Bench(BUILD, seed, table=False)
    rng = bench.rng
    target = 2
    word = 40
    plans = []
    for channels, tones, play_offset in rounds:
        close = 8 * (word + 3) + 2 + int(rng.integers(6))
        for position, tone in sorted((close - index, tone) for index, tone in enumerate(tones)):
            bench.window(tone, position, 1, state=1)
        arms = []
        for channel, tone in zip(channels, tones * len(channels)):
            entry = 20 + channel
            bench.set_entry(entry, 1 << tone, 1 << tone, {target: channel % 4})
            arms.append(bench.arm(ArmPlan(channel, 8 * word + int(rng.integers(8)), (tone,),
                                          first=entry, last=entry), timeout_margin=10))
        if len({a.word for a in arms}) != 1:
            raise DesignError("the arms of a round are satisfied on different words")
        if play_offset is not None:
            bench.drive[target].append(rm.play(8 * (arms[0].word + rm.FEEDBACK_LATENCY) + play_offset, 1))
        plans.append(arms)
        word = arms[0].word + 40
    env, prediction = await run_bench(sequence, bench, name)
    problems = check_plan(env, bench, prediction)
    figures, skipped = measure(env, prediction, strict=False)
    failures = report(env, figures, name)
    for arms in plans:
        models = [a.tags["model"] for a in arms]
        winner = min(models, key=lambda m: m.queue)
        seen = [f for f in figures if f.arm in models]
        env.log.info(f"arms on channels {[m.channel for m in models]} start channel {target} on word"
                     f" {arms[0].word + rm.FEEDBACK_LATENCY}: measured start from arm ch"
                     f" {[f.arm.channel for f in seen]}, lower arm ch {winner.channel}")
        if [f.arm for f in seen] != [winner]:
            failures.append(f"the start on channel {target} is not the lower arm's")
    return env, prediction, problems, failures


class TwoArmsOneChannelSequence(TopSequence):
    async def body(self):
        rounds = [([1, 3], [0], None), ([3, 0], [0, 1], None)]
        env, prediction, problems, failures = await arms_on_one_channel(self, "two_arms_one_channel", 506, rounds)
        await expect_counter(env, prediction, rm.COUNT_COLLISION, len(rounds))
        check(env, problems, failures)


@pyuvm.test()
class two_arms_one_channel(TopTest):
    """Two taken arms start one channel on one word: the lower arm's waveform plays and
    the channel counts one collision. Once on one tone, once on two."""

    sequence = TwoArmsOneChannelSequence


class ArmsAndPlayOneChannelSequence(TopSequence):
    async def body(self):
        rounds = [([3, 1, 0], [0, 1, 2], 3)]
        env, prediction, problems, failures = await arms_on_one_channel(self, "arms_and_play_one_channel", 507, rounds)
        await expect_counter(env, prediction, rm.COUNT_COLLISION, 1)
        check(env, problems, failures)


@pyuvm.test()
class arms_and_play_one_channel(TopTest):
    """Three taken arms and a PLAY start one channel on one word: the lowest arm wins.
    COLLISION counts each channel and word on which a start was dropped, so once."""

    sequence = ArmsAndPlayOneChannelSequence
