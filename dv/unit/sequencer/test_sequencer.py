"""Sequencer and timebase tests: pre-roll, issue, rate bound, window starts, STOP and START."""

import random

import pyuvm

from seq_env import SequencerSequence, SequencerTest
from seq_ref import (
    AHEAD,
    LEAD,
    OP_PLAY,
    OP_SET_FREQ,
    OP_SET_PHASE,
    OP_WAIT_BRANCH,
    OP_WINDOW,
    STOP_DRAIN,
    Instr,
    Schedule,
    bound_first_late,
    run_reference,
    timebase,
)

FIRST_PUSH = 2
IDLE_MARGIN = 40


def sample(word, offset=0):
    return 8 * word + offset


def window(word, offset, length=1):
    return Instr(sample(word, offset), OP_WINDOW, arg=(length - 1) | 0xABCD0000)


def tone_op(opcode, word, offset, arg):
    return Instr(sample(word, offset), opcode, arg=arg)


def first_run_cycle(schedule, start):
    """Cycle in which W reads 0 for a START given to the timebase in cycle start."""
    return start + 1 + LEAD


def word_cycle(tb, word, after=0):
    """First cycle from after on in which the running timebase reads word."""
    for cycle in range(after, len(tb)):
        if tb[cycle].running and tb[cycle].signed_word == word:
            return cycle
    raise AssertionError(f"word {word} never reached")


def late_indices(ref):
    return [index for index, issue in enumerate(ref.issues) if issue.late]


def illegal_indices(ref):
    return [index for index, issue in enumerate(ref.issues) if issue.illegal]


def before_start(queue_programs, gap=IDLE_MARGIN, spacing=8):
    """Schedule that pushes each queue's program and then starts, gap cycles after the last."""
    schedule = Schedule()
    cycle = FIRST_PUSH
    for queue, program in queue_programs:
        cycle = schedule.push_program(cycle, queue, program, spacing)
    start = max(schedule.pushes) + gap
    schedule.start(start)
    return schedule, start


class PrerollTimingSequence(SequencerSequence):
    async def body(self):
        schedule, start = before_start([(0, [window(0, 0, 8), tone_op(OP_SET_FREQ, 0, 0, 0x1234)]),
                                        (self.n_tones, [tone_op(OP_PLAY, 0, 0, 3)])])
        tb, queues = await self.run_and_check(schedule, 60, "preroll")
        assert tb[start + 1].start and tb[start + 1].preroll and tb[start + 1].signed_word == -LEAD
        zero = first_run_cycle(schedule, start)
        assert tb[zero].signed_word == 0 and not tb[zero].preroll and tb[zero - 1].preroll
        assert sum(1 for item in tb if item.preroll) == LEAD
        for ref in (queues[0], queues[self.n_tones]):
            assert not late_indices(ref) and not illegal_indices(ref)
            assert all(command.cycle == zero - LEAD + 1 for command in ref.commands)


@pyuvm.test()
class test_preroll_timing(SequencerTest):
    """START gives sixteen pre-roll cycles from W = -16, then W = 0, with commands on word 0."""

    sequence = PrerollTimingSequence


class NineOnOneWordSequence(SequencerSequence):
    async def body(self):
        for word in (0, 40):
            program = [window(word, offset, offset + 1) for offset in (3, 0, 7, 1, 6, 2, 5, 4)]
            program.append(tone_op(OP_SET_FREQ, word, 2, 0x1111))
            schedule, _ = before_start([(0, program)])
            _, queues = await self.run_and_check(schedule, word + 60, f"nine on word {word}")
            assert not late_indices(queues[0]) and not illegal_indices(queues[0])
            cycles = {command.cycle for command in queues[0].commands}
            assert len(cycles) == 1, "the word's commands arrive in one cycle"

            program = program + [tone_op(OP_SET_PHASE, word, 2, 0x2222)]
            schedule, _ = before_start([(0, program)])
            _, queues = await self.run_and_check(schedule, word + 60, f"ten on word {word}")
            assert late_indices(queues[0]) == [9], late_indices(queues[0])
            assert bound_first_late([instr.word for instr in program]) == 9


@pyuvm.test()
class test_nine_on_one_word(SequencerTest):
    """Eight WINDOWs and a SET_FREQ on one word are on time; a SET_PHASE more is late."""

    sequence = NineOnOneWordSequence


class OneSampleWindowsSequence(SequencerSequence):
    async def body(self):
        for base_word in (0, 30):
            for first_offset, count, late in ((0, 10, []), (2, 10, []), (5, 10, []), (0, 11, [10]),
                                              (5, 11, [10]), (6, 11, []), (7, 12, [11])):
                first = sample(base_word, first_offset)
                program = [Instr(first + index, OP_WINDOW, arg=0) for index in range(count)]
                schedule, _ = before_start([(0, program)])
                name = f"{count} windows from sample {first}"
                _, queues = await self.run_and_check(schedule, base_word + 60, name)
                assert late_indices(queues[0]) == late, (name, late_indices(queues[0]))
                assert bound_first_late([instr.word for instr in program]) == (late[0] if late else None)


@pyuvm.test()
class test_one_sample_windows(SequencerTest):
    """Ten one-sample windows on consecutive samples of two words are on time, eleven are not."""

    sequence = OneSampleWindowsSequence


class EightWindowsTogetherSequence(SequencerSequence):
    async def body(self):
        schedule = Schedule()
        schedule.start(FIRST_PUSH)
        tb = timebase(schedule, 200 + 40 * self.n_tones)
        # Push during the run, each group well ahead of its word
        cycle = FIRST_PUSH + 40
        for tone in range(self.n_tones):
            word = tb[cycle].signed_word + LEAD + AHEAD + 40
            offsets = list(range(8))
            random.Random(tone).shuffle(offsets)
            program = [window(word, offset, 1 + 100 * offset + tone) for offset in offsets]
            cycle = schedule.push_program(cycle, tone, program, 4)
        _, queues = await self.run_and_check(schedule, 120, "eight windows per word")
        for tone in range(self.n_tones):
            ref = queues[tone]
            assert not late_indices(ref) and not illegal_indices(ref)
            assert len(ref.commands) == 8 and len({c.cycle for c in ref.commands}) == 1


@pyuvm.test()
class test_eight_windows_together(SequencerTest):
    """Eight WINDOWs of one word arrive in one cycle on the window bus, also while running."""

    sequence = EightWindowsTogetherSequence


class SecondWindowOnSampleSequence(SequencerSequence):
    async def body(self):
        program = [window(2, 3, 4), window(2, 4, 4), window(2, 3, 9), window(3, 3, 2)]
        schedule, start = before_start([(0, program)])
        _, queues = await self.run_and_check(schedule, 60, "second window on a sample")
        assert illegal_indices(queues[0]) == [2] and not late_indices(queues[0])

        # Place an on-time WINDOW on word X, then a late one that is retargeted onto X
        schedule = Schedule()
        schedule.start(FIRST_PUSH)
        tb = timebase(schedule, 600)
        target = 100
        late_issue = word_cycle(tb, target - LEAD)
        schedule.push(late_issue - 3 - 8, 0, window(target, 5, 3))
        schedule.push(late_issue - 3, 0, window(target - 30, 5, 7))
        schedule.push(late_issue - 3 + 8, 0, window(target - 30, 6, 7))
        _, queues = await self.run_and_check(schedule, 60, "late window dropped")
        ref = queues[0]
        assert [issue.late for issue in ref.issues] == [False, True, True]
        assert illegal_indices(ref) == [1], illegal_indices(ref)


@pyuvm.test()
class test_second_window_on_sample(SequencerTest):
    """A second WINDOW on one sample is dropped with ILLEGAL, and with LATE when it is late."""

    sequence = SecondWindowOnSampleSequence


class FirstWordGroupsSequence(SequencerSequence):
    async def body(self):
        programs = []
        for tone in range(self.n_tones):
            # A SET_PHASE and eight windows on word 0, then one window a word
            program = [tone_op(OP_SET_PHASE, 0, tone % 8, 0x100 * tone)]
            program += [window(0, offset, 1) for offset in range(8)]
            program += [window(word, (tone + word) % 8, 2) for word in range(1, 6)]
            programs.append((tone, program))
        for channel in range(self.n_drive):
            # A SET_PHASE and a PLAY a word, each pair on its own sample, and a SET_FREQ on word 0
            program = []
            for word in range(6):
                offset = (channel + word) % 8
                program.append(tone_op(OP_SET_PHASE, word, offset, 0x200 * channel + word))
                program.append(tone_op(OP_PLAY, word, offset, channel % 16))
                if word == 0:
                    program.append(tone_op(OP_SET_FREQ, word, offset + 1, 0x300 * channel))
            programs.append((self.n_tones + channel, program))
        for _, program in programs:
            assert bound_first_late([instr.word for instr in program]) is None
        for gap in (IDLE_MARGIN * 10, 2):
            schedule = Schedule()
            for queue, program in programs:
                schedule.push_program(FIRST_PUSH if not schedule.pushes else max(schedule.pushes) + 2,
                                      queue, program, 2)
            start = max(schedule.pushes) + gap
            schedule.start(start)
            _, queues = await self.run_and_check(schedule, 60, f"first words, START after {gap}")
            for ref in queues:
                assert not late_indices(ref) and not illegal_indices(ref), ref.queue
                assert len(ref.commands) == len(ref.issues)


@pyuvm.test()
class test_first_word_groups(SequencerTest):
    """Groups on every sample of the first words, pushed before START, are all on time."""

    sequence = FirstWordGroupsSequence


class FullReserveSequence(SequencerSequence):
    async def body(self):
        rng = random.Random(7)
        for words in (1, 2, 5, 12):
            # Nine on word 0, then one on each later word, in a tone queue and a drive queue
            tone_program = [window(0, offset) for offset in range(8)]
            tone_program.append(tone_op(OP_SET_FREQ, 0, 1, 5))
            tone_program += [window(word, rng.randrange(8)) for word in range(1, words)]
            # Three kinds on each of words 0 to 3, then one a word
            drive_program = [tone_op(opcode, word, word, 0x10 * word + opcode) for word in range(4)
                             for opcode in (OP_SET_PHASE, OP_PLAY, OP_SET_FREQ)]
            drive_program += [tone_op(OP_PLAY, word, 5, word) for word in range(4, words + 4)]
            drive_queue = self.n_tones
            schedule, _ = before_start([(0, tone_program), (drive_queue, drive_program)])
            _, queues = await self.run_and_check(schedule, words + 60, f"reserve over {words}")
            for ref, program in ((queues[0], tone_program), (queues[drive_queue], drive_program)):
                assert bound_first_late([instr.word for instr in program]) is None
                assert not late_indices(ref) and not illegal_indices(ref), ref.queue

            # One more instruction in the first word
            extra = tone_program[:9] + [tone_op(OP_SET_PHASE, 0, 4, 9)] + tone_program[9:]
            schedule, _ = before_start([(0, extra)])
            _, queues = await self.run_and_check(schedule, words + 60, f"reserve over {words}, +1")
            assert late_indices(queues[0])[:1] == [9]
            assert bound_first_late([instr.word for instr in extra]) == 9


@pyuvm.test()
class test_full_reserve(SequencerTest):
    """k + 8 instructions in the first k words are on time, and one more is late where named."""

    sequence = FullReserveSequence


class StopInPrerollSequence(SequencerSequence):
    async def body(self):
        for stop_delay in (0, 4, LEAD - 2):
            program = [window(word, offset) for word in range(3) for offset in (1, 4, 6)]
            schedule, start = before_start([(0, program),
                                            (self.n_tones, [tone_op(OP_PLAY, w, 2, 1)
                                                             for w in range(12)])])
            stop = start + 1 + stop_delay
            schedule.stop(stop)
            tb = timebase(schedule, stop + 200)
            assert tb[stop + 1].stop and tb[stop + 1].preroll
            # Push the next program in the drain and start after it
            second = [window(word, 7, 2) for word in range(4)]
            schedule.push_program(stop + 4, 0, second, 8)
            restart = stop + 2 + STOP_DRAIN + 10
            schedule.start(restart)
            tb, queues = await self.run_and_check(schedule, 60, f"STOP {stop_delay} into pre-roll")
            ref = queues[0]
            assert all(command.cycle <= stop for command in ref.commands if command.cycle < restart)
            assert not late_indices(ref)
            zero = word_cycle(tb, 0, restart)
            later = [command for command in ref.commands if command.cycle > restart]
            assert [command.cycle for command in later] == [zero - LEAD + 1 + w for w in range(4)]


@pyuvm.test()
class test_stop_in_preroll(SequencerTest):
    """STOP in the pre-roll ends the run; commands stop before the stop cycle; the next run works."""

    sequence = StopInPrerollSequence


class StartHeldInDrainSequence(SequencerSequence):
    async def body(self):
        for start_delay in (1, 2, 30, STOP_DRAIN + 1):
            schedule, start = before_start([(0, [window(w, 0, 8) for w in range(40)])])
            stop = start + 60
            schedule.stop(stop)
            # Push a new program after the stop cycle, then START in the drain
            schedule.push_program(stop + 2, 0, [window(0, 2, 3), tone_op(OP_SET_FREQ, 0, 2, 77),
                                                window(1, 0, 4)], 2)
            schedule.start(stop + start_delay)
            tb, queues = await self.run_and_check(schedule, 120, f"START {start_delay} after STOP")
            # The STOP write is accepted one cycle before the timebase sees it
            accepted = stop - 1
            assert tb[accepted + 67].start and tb[accepted + 83].signed_word == 0
            if start_delay <= STOP_DRAIN:
                assert tb[accepted + 66].start_held
            ref = queues[0]
            assert not late_indices(ref)
            assert [c.cycle for c in ref.commands if c.cycle > stop] == [accepted + 68] * 2 + [
                accepted + 69]


@pyuvm.test()
class test_start_held_in_drain(SequencerTest):
    """START during the drain is held; the pre-roll begins when the drain ends."""

    sequence = StartHeldInDrainSequence


class ResumeDistanceSequence(SequencerSequence):
    async def body(self):
        channel = 0
        queue = self.n_tones + channel
        for taken, skip in ((False, 0), (True, 0), (True, 1), (True, 3)):
            for shift in (0, -1):
                wait_word = 40
                close = 60
                wait = Instr(sample(wait_word, 2), OP_WAIT_BRANCH, arg=0x00080400, skip=skip,
                             tone_mask=1)
                skipped = [tone_op(OP_SET_FREQ, close + 60, 1, 0xDEAD0000 + i) for i in range(skip)]
                follow = [tone_op([OP_SET_PHASE, OP_PLAY, OP_SET_FREQ][n - 1],
                                  close + 35 + n + (shift if n == 1 else 0), n, 0x40 + n)
                          for n in range(1, 4)]
                program = [wait] + (skipped if taken else []) + follow
                schedule, start = before_start([(queue, program)])
                tb = timebase(schedule, start + 400)
                handoff = word_cycle(tb, close + 20)
                schedule.outcome(handoff, channel, taken)
                name = f"resume taken={taken} skip={skip} shift={shift}"
                _, queues = await self.run_and_check(schedule, 140, name)
                ref = queues[queue]
                lates = [issue.instr.arg & 0xFF for issue in ref.issues if issue.late]
                assert lates == ([0x41] if shift else []), (name, lates)


@pyuvm.test()
class test_resume_distance(SequencerTest):
    """After a WAIT_BRANCH the nth instruction is on time from word W + 35 + n."""

    sequence = ResumeDistanceSequence


def bounded_program(rng, drive, words, fill):
    """Time-ordered program from word 0 that keeps to the rate bound, filled to it with
    probability fill at each word."""
    kinds = [OP_PLAY, OP_SET_FREQ, OP_SET_PHASE] if drive else [OP_WINDOW] * 6 + [
        OP_SET_FREQ, OP_SET_PHASE]
    program = []
    for word in range(words):
        used = set()
        tries = 12 if rng.random() < fill else rng.randrange(3)
        for _ in range(tries):
            opcode = rng.choice(kinds)
            offset = rng.randrange(8)
            key = (opcode, offset) if opcode == OP_WINDOW else opcode
            if key in used:
                continue
            candidate = program + [Instr(sample(word, offset), opcode,
                                         arg=rng.getrandbits(32))]
            if bound_first_late([instr.word for instr in candidate]) is not None:
                break
            used.add(key)
            program = candidate
    return program


def add_breaking(rng, program, drive):
    """Program with one more instruction, of a kind and sample still free on its word, so that
    it breaks the bound and nothing is dropped before the first late one."""
    words = sorted({instr.word for instr in program})
    rng.shuffle(words)
    kinds = [OP_PLAY, OP_SET_FREQ, OP_SET_PHASE] if drive else [OP_SET_FREQ, OP_SET_PHASE]
    for word in words:
        taken = {(i.opcode, i.offset if i.opcode == OP_WINDOW else 0)
                 for i in program if i.word == word}
        free = [(opcode, 0) for opcode in kinds if (opcode, 0) not in taken]
        if not drive:
            free += [(OP_WINDOW, offset) for offset in range(8) if (OP_WINDOW, offset) not in taken]
        if free:
            opcode, offset = rng.choice(free)
            position = max(i for i, instr in enumerate(program) if instr.word == word) + 1
            extra = Instr(sample(word, offset), opcode, arg=rng.getrandbits(32))
            return program[:position] + [extra] + program[position:]
    return program


class RandomAtBoundSequence(SequencerSequence):
    async def body(self):
        for seed in range(6):
            rng = random.Random(1000 + seed)
            programs = []
            for queue in range(self.n_queues):
                program = bounded_program(rng, queue >= self.n_tones, rng.randrange(4, 30), 0.7)
                if seed % 2 and program:
                    program = add_breaking(rng, program, queue >= self.n_tones)
                programs.append((queue, program))
            schedule = Schedule()
            cycle = FIRST_PUSH
            for queue, program in programs:
                for instr in program:
                    cycle = schedule.push_program(cycle, queue, [instr], 0) + rng.choice([2, 4, 8])
            start = max(schedule.pushes) + rng.choice([2, 3, 9, 60])
            schedule.start(start)
            last = max((instr.word for _, program in programs for instr in program), default=0)
            schedule.stop(start + LEAD + last + 40)
            _, queues = await self.run_and_check(schedule, 100, f"bound seed {seed}")
            for queue, program in programs:
                ref = queues[queue]
                named = bound_first_late([instr.word for instr in program])
                lates = late_indices(ref)
                assert (lates[0] if lates else None) == named, (seed, queue, lates, named)
                dropped = [index for index in illegal_indices(ref) if index < (named or len(program))]
                assert not dropped, (seed, queue, dropped)


@pyuvm.test()
class test_random_at_bound(SequencerTest):
    """Random programs at the rate bound, pushed before START: on time, or late where named."""

    sequence = RandomAtBoundSequence


class RandomTrafficSequence(SequencerSequence):
    async def body(self):
        opcodes = [OP_WINDOW] * 4 + [OP_PLAY] * 3 + [OP_SET_FREQ, OP_SET_PHASE, 0x00, 0x07, 0xFF]
        for seed in range(4):
            rng = random.Random(2000 + seed)
            schedule = Schedule()
            horizon = 3000
            control = sorted(rng.sample(range(50, horizon - 200), 10))
            for index, cycle in enumerate(control):
                (schedule.start if index % 2 == 0 else schedule.stop)(cycle)
                if rng.random() < 0.4:
                    schedule.start(cycle + rng.randrange(2, 90))
            tb = timebase(schedule, horizon + 200)
            cycle = FIRST_PUSH
            while cycle < horizon:
                queue = rng.randrange(self.n_queues)
                view = tb[cycle].signed_word if tb[cycle].running else -LEAD
                word = max(0, view + rng.choice([-5, 10, 18, 24, 30, 40, 60]) + rng.randrange(6))
                instr = Instr(sample(word, rng.randrange(8)), rng.choice(opcodes),
                              arg=rng.getrandbits(32))
                # Keep to one register write every two cycles around CTRL writes
                control_near = {cycle - 1, cycle, cycle + 1} & (schedule.starts | schedule.stops)
                if not control_near:
                    schedule.push(cycle, queue, instr)
                cycle += rng.choice([2, 2, 3, 4, 8, 16])
            _, queues = await self.run_and_check(schedule, 150, f"traffic seed {seed}")
            assert sum(len(late_indices(ref)) for ref in queues) > 0
            assert sum(len(illegal_indices(ref)) for ref in queues) > 0


@pyuvm.test()
class test_random_traffic(SequencerTest):
    """Random pushes through runs, STOPs and held STARTs, with late, dropped and illegal ones."""

    sequence = RandomTrafficSequence


class StopFlushSequence(SequencerSequence):
    async def body(self):
        channel = 1 % self.n_drive
        queue = self.n_tones + channel
        for case in ("waiting", "skip debt", "outcome in stop cycle"):
            wait = Instr(sample(10, 1), OP_WAIT_BRANCH, arg=0x00100000, skip=5, tone_mask=2)
            program = [wait, tone_op(OP_PLAY, 80, 0, 1), tone_op(OP_SET_PHASE, 80, 0, 2)]
            schedule, start = before_start([(queue, program)])
            tb = timebase(schedule, start + 600)
            stop = word_cycle(tb, 40)
            if case == "skip debt":
                schedule.outcome(word_cycle(tb, 30), channel, True)
            elif case == "outcome in stop cycle":
                schedule.outcome(stop + 1, channel, True)
            schedule.stop(stop)
            second = [tone_op(OP_SET_FREQ, word, 3, word) for word in (0, 1, 2)]
            schedule.push_program(stop + 4, queue, second, 8)
            restart = stop + 2 + STOP_DRAIN + 20
            schedule.start(restart)
            _, queues = await self.run_and_check(schedule, 60, f"STOP flush, {case}")
            ref = queues[queue]
            delivered = [command.instr.arg for command in ref.commands if command.cycle > restart]
            assert delivered == [0, 1, 2], (case, delivered)
            assert not late_indices(ref)


@pyuvm.test()
class test_stop_flush(SequencerTest):
    """STOP ends a wait and discards outstanding skips; pushes after it serve the next run."""

    sequence = StopFlushSequence


class BoundAgainstIssueRulesSequence(SequencerSequence):
    async def body(self):
        rng = random.Random(3)
        opcodes = [OP_WINDOW] * 5 + [OP_SET_FREQ, OP_SET_PHASE]
        checked = 0
        for trial in range(400):
            used = set()
            program = []
            word = 0
            size = rng.randrange(5, 40)
            while len(program) < size:
                word += rng.choice([0, 0, 0, 1, 1, 2])
                opcode = rng.choice(opcodes)
                offset = rng.randrange(8)
                key = (word, opcode, offset if opcode == OP_WINDOW else 0)
                if key not in used:
                    used.add(key)
                    program.append(Instr(sample(word, offset), opcode))
            schedule, start = before_start([(0, program)], gap=rng.choice([2, 3, 5, 40]),
                                           spacing=rng.choice([2, 4, 8]))
            _, queues = run_reference(schedule, 1, 0, start + LEAD + word + 40)
            lates = late_indices(queues[0])
            assert len(queues[0].issues) == len(program)
            named = bound_first_late([instr.word for instr in program])
            assert (lates[0] if lates else None) == named, (trial, lates, named)
            checked += named is not None
        self.dut._log.info("bound and issue rules agree on 400 programs, %d of them with a late one",
                      checked)


@pyuvm.test()
class test_bound_against_issue_rules(SequencerTest):
    """The rate bound names exactly the first late instruction that the issue rules give."""

    sequence = BoundAgainstIssueRulesSequence
