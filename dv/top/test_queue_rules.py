"""Late queues and CLEAR during a wait."""

import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from model.script import Script
from model.stimulus import AdcStimulus
from test_coverage_gaps import counter_of, run_program
from test_feedback_lib import ArmPlan, Bench, check_plan
from test_review_cases import clear_only, push_only, started
from test_windows_short import Program, start_and_run, tones_under_test
from windows_lib import BUILD, noise, rng_for


def late_summary(env, prediction, tone):
    """Log a tone queue's issues and records as the model gives them, and return its
    late and dropped issues and the records of the last run."""
    issues = prediction.queues[tone].issues
    late = [issue for issue in issues if issue.late]
    dropped = [issue for issue in issues if issue.status == "dropped"]
    records = [r for r in prediction.records[tone] if r.run == len(prediction.runs) - 1]
    run = prediction.runs[0]
    for issue in late[:4] + late[-2:]:
        env.log.info(f"tone {tone}: {issue.instr.describe()} issued at W = {issue.cycle - run.w0},"
                     f" takes effect at {issue.word}.{issue.offset}")
    received = sum(1 for r in records if r.observed is not None)
    env.log.info(f"tone {tone}: {len(issues)} issues, {len(late)} late, {len(dropped)} dropped,"
                 f" {len(records)} records, {received} received")
    return late, dropped, records


# Late windows on consecutive samples

class LateWindowTrainSequence(TopSequence):
    async def body(self):
        rng = rng_for(1201)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 120))
        env = self.bench(adc)
        await env.start()
        count = 30

        async def steps():
            s = Script(BUILD)
            for tone in tones_under_test():
                program = Program(tone)
                for sample in range(count):
                    program.window(sample, 1)
                program.push(s)
            prediction = await start_and_run(env, s, 80, "late_window_train")

            tones = tones_under_test()
            for tone in tones:
                late, dropped, records = late_summary(env, prediction, tone)
                assert len(records) == count, f"tone {tone}: model gives {len(records)} records"
                assert len(late) == count - 10 and not dropped, \
                    f"tone {tone}: model gives {len(late)} late and {len(dropped)} dropped"
                run = prediction.runs[0]
                for issue in late:
                    assert issue.word == issue.cycle - run.w0 + rm.LEAD and issue.offset == issue.instr.offset
            late_count = counter_of(prediction, rm.COUNT_LATE)
            illegal = counter_of(prediction, rm.COUNT_ILLEGAL)
            must, _ = prediction.errors
            env.log.info(f"model: LATE counter {late_count}, ILLEGAL counter {illegal}, ERROR {must:#05x}")
            assert late_count == (count - 10) * len(tones) and illegal == 0
            assert not must >> rm.ERR_ILLEGAL & 1

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class late_window_train(TopTest):
    """Thirty one-sample windows on samples 0 to 29, pushed before START. The first ten
    are on time, and each later one takes effect on W + 16 of its issue cycle at its own
    offset. Late windows on one offset land on different words, so none is dropped and
    ILLEGAL stays clear."""

    sequence = LateWindowTrainSequence


# Random tone program that runs late

class LateRandomToneQueueSequence(TopSequence):
    async def body(self):
        rng = rng_for(1202)
        groups = 80
        end_word = 2 * groups + 120
        adc = AdcStimulus(BUILD.n_lines, noise(rng, end_word + 40))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            for tone in tones_under_test():
                program = Program(tone)
                # Three instructions every two words, which is more than a queue issues on time
                for group in range(groups):
                    base = 16 * group
                    samples = sorted(int(x) for x in rng.integers(base, base + 16, 3))
                    kinds = rng.permutation(["freq", "phase", "window"])
                    for sample, kind in zip(samples, kinds):
                        if kind == "freq":
                            program.set_freq(sample, int(rng.integers(1 << 32)))
                        elif kind == "phase":
                            program.set_phase(sample, int(rng.integers(1 << 32)))
                        else:
                            program.window(sample, int(rng.integers(1, 13)))
                program.push(s)
            prediction = await start_and_run(env, s, end_word, "late_random_tone_queue")

            for tone in tones_under_test():
                late, dropped, records = late_summary(env, prediction, tone)
                kinds = {issue.instr.opcode for issue in late}
                assert len(late) >= groups, f"tone {tone}: only {len(late)} late instructions"
                assert kinds == {rm.OP_SET_FREQ, rm.OP_SET_PHASE, rm.OP_WINDOW}, \
                    f"tone {tone}: late opcodes {sorted(kinds)}"
                assert len(records) == groups - sum(1 for i in dropped if i.instr.opcode == rm.OP_WINDOW)
            env.log.info(f"model: LATE counter {counter_of(prediction, rm.COUNT_LATE)},"
                         f" ILLEGAL counter {counter_of(prediction, rm.COUNT_ILLEGAL)}")

        await env.run(steps(), max_cycles=40000)


@pyuvm.test()
class late_random_tone_queue(TopTest):
    """A SET_FREQ, a SET_PHASE and a WINDOW at random samples of every pair of words,
    pushed before START. The queue falls behind, so most instructions after the first
    few words run late, each on W + 16 of its issue cycle."""

    sequence = LateRandomToneQueueSequence


# CLEAR while a queue waits

class ClearDuringWaitSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 1203, table=False)
        # Entry 0 matches every result vector and starts nothing
        bench.set_entry(0, 0, 0, {})
        # Channel 0 is cleared after the delivery of its WAIT_BRANCH, channel 1 after
        # the issue and before the delivery. A push takes about 12 cycles, so the wait
        # lies 30 words after the word in which its push completes.
        cases = {0: (30, 72, 85), 1: (140, 195, 173)}
        held, pushes, arms = {}, {}, {}
        for channel, (push_word, arm_word, clear_word) in cases.items():
            arm = bench.arm(ArmPlan(channel, 8 * arm_word, (), first=0, last=0, timeout=5, skip=1),
                            push_word=push_word)
            held[channel] = rm.play(8 * (push_word + 200), 0)
            bench.push_at(push_word, channel, held[channel])
            bench.at(clear_word, clear_only(channel))
            resume = bench.resume_word(arm)
            pushes[channel] = [rm.play(8 * (resume + 60) + 3, 1), rm.play(8 * (resume + 62) + 5, 2)]
            bench.at(resume + 4, push_only(channel, pushes[channel]))
            arms[channel] = arm
        env, prediction = await run_program(self, bench, "clear_during_wait", end_word=340)

        problems = check_plan(env, bench, prediction)
        assert not problems, f"{len(problems)} waits resolve otherwise than planned"
        run = prediction.runs[0]
        for channel, arm in arms.items():
            arm_word = cases[channel][1]
            queue = prediction.queues[rm.DRIVE_QUEUE_FIRST + channel]
            wait = next(i for i in queue.issues if i.instr.opcode == rm.OP_WAIT_BRANCH)
            discards = {(d.instr.sample, d.reason): d.cycle for d in queue.discards}
            clear_cycle = discards.get((held[channel].sample, "clear"))
            delivery = run.cycle_of_word(wait.word - rm.CMD_LEAD)
            plays = started(prediction, channel)
            env.log.info(f"channel {channel}: WAIT_BRANCH issued in cycle {wait.cycle} and delivered in"
                         f" cycle {delivery}, CLEAR in cycle {clear_cycle}, arm entry {arm.entry},"
                         f" resume word {bench.resume_word(arm)}, model plays on samples {plays}")
            assert not wait.late and wait.word == arm_word, f"channel {channel}: the wait is late"
            assert clear_cycle is not None, f"channel {channel}: the CLEAR does not discard the held PLAY"
            if channel == 0:
                assert delivery < clear_cycle < run.cycle_of_word(bench.resume_word(arm))
            else:
                assert wait.cycle < clear_cycle <= delivery
            assert (pushes[channel][0].sample, "skip") in discards, \
                f"channel {channel}: the skip does not fall on the first push after the hand-off"
            assert arm.entry == 0 and plays == [pushes[channel][1].sample]
        assert counter_of(prediction, rm.COUNT_LATE) == 0 and counter_of(prediction, rm.COUNT_ILLEGAL) == 0


@pyuvm.test()
class clear_during_wait(TopTest):
    """A WAIT_BRANCH with an empty tone mask, timeout 5 and skip 1, matched by entry 0,
    has a PLAY behind it. The queue is cleared while it waits, which discards the PLAY,
    so the skip of the taken outcome falls on the first push after the hand-off and the
    second push plays. Channel 0 is cleared after the wait's delivery, channel 1 between
    its issue and its delivery."""

    sequence = ClearDuringWaitSequence
