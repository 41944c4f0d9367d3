"""Resume distance and the wait offset rule at the ports of etq_top."""

import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from test_feedback_lib import (BUILD, RESUME, ArmPlan, Bench, DesignError, check_plan, edge, measure,
                               report, run_bench, single_tone_table)

PHASES = [(2 * k + 1) << 28 for k in range(8)]


def case_lanes(index):
    """Waiting channel and awaited tone of a case. The tone's entry starts another channel."""
    channel = index % BUILD.n_drive
    return channel, (channel + 1) % BUILD.n_tones


def outcome_word(arm):
    return arm.tags["deadline"] if arm.timed_out else arm.word


class ResumeCase:
    """A wait, the instructions that a taken outcome skips, and the continuation."""

    def __init__(self, name, taken, skip, group=False, early=0, arriving=False, after_outcome=False,
                 timeout=False):
        self.name = name
        self.taken = taken
        self.skip = skip
        self.group = group
        self.early = early
        self.arriving = arriving
        self.after_outcome = after_outcome
        self.timeout = timeout
        self.arm = None
        self.first_play = None

    def plan(self, bench, index, word):
        """Place the case from `word` on and return the first word free for the next."""
        rng = bench.rng
        channel, tone = case_lanes(index)
        distance = 200 if self.arriving else int(rng.integers(20, 40) if self.timeout else rng.integers(2, 30))
        close = 8 * (word + distance) + int(rng.integers(8))
        length = int(rng.choice([1, 8, 24]))
        bench.window(tone, close - length + 1, length, state=int(bool(self.taken)))
        arm = ArmPlan(channel, 8 * word + int(rng.integers(8)), (tone,), first=tone, last=tone,
                      skip=self.skip, kinds=())
        arm.timeout = distance - 10 if self.timeout else distance + int(rng.integers(0, 100))
        # Once a channel takes pushes while running, later cases on it must follow them
        early_push = word - 40 if channel in bench.deferred else None
        bench.arm(arm, push_word=early_push)
        if arm.timed_out != self.timeout or (arm.entry is not None) != bool(self.taken):
            raise DesignError(f"{self.name}: the program does not give the case's outcome")
        self.arm = arm
        base = outcome_word(arm)

        # The nth instruction after the wait is on time from word base + 35 + n
        first_word = base + RESUME - self.early + (1 if self.group else 0)
        offset = int(rng.integers(8))
        if self.after_outcome:
            first_word = base + 100
        effective = [rm.play(8 * first_word + offset, int(rng.integers(4)))]
        if self.group:
            phase = rm.set_phase(8 * first_word + int(rng.integers(offset + 1)), PHASES[int(rng.integers(8))])
            effective.insert(0, phase)
        skipped_from = base + 40 if self.after_outcome else first_word + 8
        skippable = [rm.play(8 * (skipped_from + 4 * k) + int(rng.integers(8)), int(rng.integers(4)))
                     for k in range(self.skip)]
        program = skippable + effective if self.taken else effective + skippable
        self.first_play = effective[-1]

        # Push the first part before START and the rest while the queue waits or after its outcome
        ahead, later_words = program, []
        if self.arriving:
            ahead, later_words = program[:4], [(word - 6, i) for i in program[4:]]
        elif self.after_outcome:
            ahead, later_words = program[:1], [(base + rm.HANDOFF + 2, i) for i in program[1:]]
        for instr in ahead:
            if early_push is None:
                bench.drive[channel].append(instr)
            else:
                bench.push_at(early_push, channel, instr)
        for push_word, instr in later_words:
            bench.push_at(push_word, channel, instr)
        if later_words:
            bench.deferred.add(channel)
        return max(i.word for i in program) + 12


async def run_resume(sequence, cases, name, seed, late):
    bench = Bench(BUILD, seed, table=False)
    single_tone_table(bench)
    word = 30
    for index, case in enumerate(cases):
        word = case.plan(bench, index, word)
    env, prediction = await run_bench(sequence, bench, name, end_word=word + 40)
    problems = check_plan(env, bench, prediction)
    figures, _ = measure(env, prediction)
    failures = report(env, figures, name)
    run = prediction.runs[0]

    # Resume distance of every case, measured on its own channel
    issues = {}
    for queue, model in prediction.queues.items():
        for issue in model.issues:
            issues[(queue, issue.instr)] = issue
    for case in cases:
        arm = case.arm
        base = outcome_word(arm)
        want = case.first_play.word + case.early
        seen_word, seen_offset = edge(env, prediction, arm.channel, 8 * want + case.first_play.offset,
                                      run.cycle_of_word(base))
        queue = prediction.queues[rm.DRIVE_QUEUE_FIRST + arm.channel]
        issue = issues.get((queue.queue, case.first_play))
        env.log.info(f"{case.name}: outcome word {base} ({'timeout' if arm.timed_out else 'satisfied'}),"
                     f" continuation PLAY {case.first_play.describe()}"
                     f" issued in word {None if issue is None else issue.cycle - run.w0}"
                     f" {'late' if issue is not None and issue.late else 'on time'},"
                     f" first DAC sample at {base} + {None if seen_word is None else seen_word - base}"
                     f" offset {seen_offset}")
        if issue is None or issue.late != bool(case.early):
            problems.append(f"{case.name}: the model issues the PLAY {'late' if issue and issue.late else 'on time'}")
        if (seen_word, seen_offset) != (want, case.first_play.offset):
            failures.append(f"{case.name}: continuation first sample at {seen_word}.{seen_offset},"
                            f" expected {want}.{case.first_play.offset}")
        if case.arriving:
            wait_issue = issues[(queue.queue, arm.instruction())]
            handoff = run.cycle_of_word(base + rm.HANDOFF)
            pushes = [i.push_cycle for i in queue.issues] + [d.push_cycle for d in queue.discards]
            during = [c for c in pushes if wait_issue.cycle < c <= handoff]
            env.log.info(f"{case.name}: wait issued in cycle {wait_issue.cycle}, {len(during)} of its"
                         f" instructions pushed while it waited, the last in cycle {max(during, default=None)},"
                         f" hand-off in cycle {handoff}")
            if not during or max(during) > handoff - rm.PUSH_TO_ISSUE:
                raise DesignError(f"{case.name}: pushes do not arrive while the queue waits")

    # LATE as the model counts it, and the counter as read
    value, _ = await env.read(rm.REG_COUNT_BASE + 4 * rm.COUNT_LATE)
    expected = prediction.counters[rm.COUNT_LATE]
    env.log.info(f"LATE counter reads {value}, model {expected}, program intends {late}")
    if expected != (late, late):
        problems.append(f"model LATE count {expected}, the program intends {late}")
    for failure in failures:
        env.log.error(failure)
    assert not problems, f"{len(problems)} outcomes differ from the program"
    assert not failures, f"{len(failures)} resume or latency failures"
    assert value == late, f"LATE counter {value}, expected {late}"


class ResumeDistanceSequence(TopSequence):
    async def body(self):
        cases = [
            ResumeCase("taken, skip 0", True, 0),
            ResumeCase("not taken, skip 0", False, 0),
            ResumeCase("taken, skip 1", True, 1),
            ResumeCase("not taken, skip 1", False, 1),
            ResumeCase("taken, skip 12, pushes arriving", True, 12, arriving=True),
            ResumeCase("not taken, skip 12, pushes arriving", False, 12, arriving=True),
            ResumeCase("taken, skip 12, pushed ahead", True, 12),
            ResumeCase("taken, SET_PHASE and PLAY at W + 37", True, 0, group=True),
            ResumeCase("not taken, SET_PHASE and PLAY at W + 37", False, 2, group=True),
            ResumeCase("taken, skip 3 of which 2 pushed after the outcome", True, 3, after_outcome=True),
            ResumeCase("timeout, skip 1", False, 1, timeout=True),
        ]
        await run_resume(self, cases, "resume_distance", 401, late=0)


@pyuvm.test()
class resume_distance(TopTest):
    """The first instruction after a wait at W + 36 on the taken, not-taken and timeout
    paths, with skips of 0, 1 and 12, pushes arriving while the queue waits, skips of
    instructions pushed after the outcome, and a SET_PHASE and PLAY pair at W + 37."""

    sequence = ResumeDistanceSequence


class ResumeOneWordEarlySequence(TopSequence):
    async def body(self):
        await run_resume(self, [ResumeCase("taken, PLAY at W + 35", True, 1, early=1)], "resume_one_word_early",
                         402, late=1)


@pyuvm.test()
class resume_one_word_early(TopTest):
    """A continuation PLAY at W + 35 is late and plays on W + 36 at its own offset."""

    sequence = ResumeOneWordEarlySequence


class ResumePairOneWordEarlySequence(TopSequence):
    async def body(self):
        await run_resume(self, [ResumeCase("not taken, SET_PHASE and PLAY at W + 36", False, 0, group=True, early=1)],
                         "resume_pair_one_word_early", 403, late=1)


@pyuvm.test()
class resume_pair_one_word_early(TopTest):
    """A SET_PHASE and PLAY pair at W + 36: the PLAY, second after the wait, is late and
    plays on W + 37 at its own offset."""

    sequence = ResumePairOneWordEarlySequence


# Wait offset rule
def offset_cases():
    cases = []
    for offset in range(8):
        cases.append(("at", offset))
    for offset in range(7):
        cases.append(("after", offset))
    for offset in range(8):
        cases.append(("before", offset))
    for offset in (1, 4, 7):
        cases.append(("two in the word", offset))
    return cases


def plan_offsets(bench):
    rng = bench.rng
    word = 30
    plans = []
    for index, (kind, offset) in enumerate(offset_cases()):
        channel, tone = case_lanes(index)
        arm_sample = 8 * word + offset
        state = index % 2
        if kind == "at":
            length = int(rng.integers(1, 13))
            bench.window(tone, arm_sample - length + 1, length, state=1)
        elif kind == "after":
            close = arm_sample + int(rng.integers(1, 8 - offset))
            length = int(rng.integers(1, 20))
            bench.window(tone, close - length + 1, length, state=1)
        elif kind == "before":
            # The window before the wait's sample reads the opposite of the one that counts
            length = int(rng.integers(1, 20))
            bench.window(tone, arm_sample - length, length, state=state)
            close = 8 * (word + int(rng.integers(2, 6))) + int(rng.integers(8))
            bench.window(tone, close - 7, 8, state=1 - state)
        else:
            start = 8 * (word - 1) + int(rng.integers(8))
            bench.window(tone, start, arm_sample - start, state=state)
            bench.window(tone, arm_sample, 1, state=1 - state)
        arm = ArmPlan(channel, arm_sample, (tone,), first=tone, last=tone, kinds=())
        bench.arm(arm, timeout_margin=int(rng.integers(0, 50)))
        arm.tags["case"] = f"{kind}, wait offset {offset}"
        plans.append(arm)
        word = arm.word + 40
    return plans


class WaitOffsetRuleSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 404, table=False)
        single_tone_table(bench)
        plans = plan_offsets(bench)
        env, prediction = await run_bench(self, bench, "wait_offset_rule")
        problems = check_plan(env, bench, prediction)
        figures, _ = measure(env, prediction)
        failures = report(env, figures, "wait_offset_rule")
        for plan in plans:
            model = plan.tags.get("model")
            closes = [w.describe() for w in bench.tone_windows[plan.tones[0]]
                      if abs(w.close_word - (plan.sample >> 3)) < 8]
            env.log.info(f"{plan.tags['case']}: wait at {plan.sample >> 3}.{plan.sample & 7}, windows {closes},"
                         f" satisfied at {plan.word}, {'taken' if plan.entry is not None else 'not taken'};"
                         f" model {None if model is None else model.describe()}")
        taken = sum(1 for p in plans if p.entry is not None)
        assert len(figures) == taken, f"{len(figures)} conditional pulses measured for {taken} taken waits"
        assert not problems, f"{len(problems)} waits resolve otherwise than the program plans"
        assert not failures, f"{len(failures)} conditional pulses off W + 32"


@pyuvm.test()
class wait_offset_rule(TopTest):
    """A window closing on the sample before the wait's, on it and after it, in the
    wait's own word. Only a close at or after the wait's sample counts."""

    sequence = WaitOffsetRuleSequence
