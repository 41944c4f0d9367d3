"""Branch unit tests."""

import random
from collections import Counter

import pyuvm

from branch_bench import build, expect_arm
from branch_env import BranchSequence, BranchTest
from branch_ref import (
    CMD_LEAD,
    FEEDBACK_LATENCY,
    HANDOFF,
    SAMPLES_PER_WORD,
    TABLE_ENTRIES,
    Entry,
    Plan,
    empty_table,
    entry,
)

N_TONES, N_DRIVE = build()
PRESENT = (1 << N_TONES) - 1
ABSENT = 0xFFFF & ~PRESENT
FIRST_WORD = 30


def state_bit(tone):
    return 1 << tone


def leak_bit(tone):
    return 1 << (16 + tone)


def place(run, word, span):
    """Channel and word, from word on, at which an arm is free for span words."""
    while True:
        arrival = word - CMD_LEAD
        if any(run.busy.get(c, -1) < arrival for c in range(N_DRIVE)):
            return run.channel(word, word + span), word
        word += 1


def split(sample):
    return sample // SAMPLES_PER_WORD, sample % SAMPLES_PER_WORD


def expected_arms(intents):
    """An intent check that every planned arm ends as the test expects."""

    def intent(reference):
        for wait, kind, index, close in intents:
            expect_arm(reference, wait, kind, index, close)

    return intent


class HandoffSingleToneSequence(BranchSequence):
    async def body(self):
        plan = Plan("handoff", N_TONES, N_DRIVE, seed=101)
        rng = random.Random(201)
        plan.idle(5)
        count = 32
        run = plan.run(FIRST_WORD + 30 * count + 40)
        table = list(empty_table())
        for tone in range(N_TONES):
            table[2 * tone] = entry(state_bit(tone), state_bit(tone), {tone % N_DRIVE: tone})
            table[2 * tone + 1] = entry(0, 0, {(N_DRIVE - 1 - tone) % N_DRIVE: 15 - tone})
        plan.set_table(0, table)

        intents = []
        for index in range(count):
            tone = index % N_TONES
            word = FIRST_WORD + 30 * index
            offset = rng.randrange(8)
            close, close_offset = split(8 * word + offset + rng.randrange(32))
            state = rng.random() < 0.6
            first = 2 * tone
            last = first + (1 if index % 3 else 0)
            channel = run.channel(word, close + HANDOFF)
            wait = run.wait(channel, word, offset, state_bit(tone), first, last, timeout=8)
            run.result(tone, close, close_offset, state, rng.random() < 0.5)
            if state:
                intents.append((wait, "taken", first, close))
            elif last > first:
                intents.append((wait, "taken", last, close))
            else:
                intents.append((wait, "not taken", None, close))

        intent = expected_arms(intents)

        board, reference = await self.run_plan(plan, intent)
        latencies = board.handoff_latencies(plan, reference)
        assert len(latencies) == count, f"handoff: {len(latencies)} outcomes seen for {count} arms"
        assert set(latencies) == {HANDOFF}, f"handoff: latencies {sorted(set(latencies))}"
        print(
            f"handoff: {count} arms, outcome and feedback start in cycle W + {HANDOFF} for every one, "
            f"so the conditional pulse starts on word W + {HANDOFF} + {FEEDBACK_LATENCY - HANDOFF} "
            f"= W + {FEEDBACK_LATENCY}"
        )


@pyuvm.test()
class test_handoff_single_tone(BranchTest):
    """Single-tone waits: outcome and feedback start in the cycle of word W + 20."""

    sequence = HandoffSingleToneSequence


class LastCloseToneSequence(BranchSequence):
    async def body(self):
        plan = Plan("last_close", N_TONES, N_DRIVE, seed=102)
        rng = random.Random(202)
        plan.idle(5)
        spacing = 10
        count = N_TONES * SAMPLES_PER_WORD
        run = plan.run(FIRST_WORD + spacing * count + 40)
        table = list(empty_table())
        for tone in range(N_TONES):
            table[tone] = entry(state_bit(tone), state_bit(tone), {tone % N_DRIVE: tone})
            table[16 + tone] = entry(state_bit(tone), 0, {(tone + 1) % N_DRIVE: 15 - tone})
        plan.set_table(0, table)

        intents = []
        sizes = Counter()
        for index in range(count):
            last_tone = index // SAMPLES_PER_WORD
            last_offset = index % SAMPLES_PER_WORD
            size = 1 + (index * 5) % N_TONES
            others = rng.sample([t for t in range(N_TONES) if t != last_tone], size - 1)
            sizes[size] += 1
            word = FIRST_WORD + spacing * index
            offset = rng.randrange(8)
            close = word + 1 + rng.randrange(3)
            last_sample = 8 * close + last_offset
            for tone in others:
                sample = rng.randrange(8 * word + offset, last_sample)
                run.result(tone, *split(sample), rng.random() < 0.5, rng.random() < 0.5)
            stale = 8 * word + offset - 1 - rng.randrange(8)
            run.result(last_tone, *split(stale), rng.random() < 0.5)
            state = rng.random() < 0.5
            run.result(last_tone, close, last_offset, state, rng.random() < 0.5)
            first = last_tone if index % 2 else 16 + last_tone
            mask = state_bit(last_tone)
            for tone in others:
                mask |= state_bit(tone)
            channel = run.channel(word, close + HANDOFF)
            wait = run.wait(channel, word, offset, mask, first, first, timeout=12)
            taken = state if first < 16 else not state
            intents.append((wait, "taken" if taken else "not taken", first if taken else None, close))

        intent = expected_arms(intents)

        print(f"last_close: {count} arms, mask sizes {sorted(sizes.items())}")
        board, reference = await self.run_plan(plan, intent)
        latencies = board.handoff_latencies(plan, reference)
        assert set(latencies) == {HANDOFF} and len(latencies) == count
        print(f"last_close: hand-off at W + {HANDOFF} for every mask size, last tone and offset")


@pyuvm.test()
class test_last_close_tone(BranchTest):
    """Masks of 1 to all tones, each tone closing last at each offset."""

    sequence = LastCloseToneSequence


class WaitOffsetRuleSequence(BranchSequence):
    async def body(self):
        plan = Plan("wait_offset", N_TONES, N_DRIVE, seed=103)
        rng = random.Random(203)
        plan.idle(5)
        spacing = 10
        count = 3 * SAMPLES_PER_WORD
        run = plan.run(FIRST_WORD + spacing * count + 40)
        table = list(empty_table())
        for tone in range(N_TONES):
            table[tone] = entry(state_bit(tone), state_bit(tone), {tone % N_DRIVE: 1 + tone % 8})
        plan.set_table(0, table)

        intents = []
        for index in range(count):
            offset = index // 3
            case = ("before", "at", "after")[index % 3]
            tone = index % N_TONES
            word = FIRST_WORD + spacing * index
            sample = 8 * word + offset
            # A close two words before the wait arrives after it and never counts
            run.result(tone, word - 2, rng.randrange(8), True)
            if case == "before":
                run.result(tone, *split(sample - 1), True)
                run.result(tone, word + 2, 3, False)
                satisfied, kind = word + 2, "not taken"
            elif case == "at":
                run.result(tone, word, offset, True)
                satisfied, kind = word, "taken"
            else:
                close, close_offset = split(sample + 1)
                run.result(tone, close, close_offset, True)
                satisfied, kind = close, "taken"
            channel = run.channel(word, word + 2 + HANDOFF)
            wait = run.wait(channel, word, offset, state_bit(tone), tone, tone, timeout=6, label=case)
            intents.append((wait, kind, tone if kind == "taken" else None, satisfied))

        await self.run_plan(plan, expected_arms(intents))
        print("wait_offset: before the wait's sample never counts, on and after it count, offsets 0 to 7")


@pyuvm.test()
class test_wait_offset_rule(BranchTest):
    """Closes one sample before, on and after the wait's sample, at every wait offset."""

    sequence = WaitOffsetRuleSequence


class TwoResultsOneWordSequence(BranchSequence):
    async def body(self):
        plan = Plan("two_in_word", N_TONES, N_DRIVE, seed=114)
        rng = random.Random(214)
        plan.idle(5)
        spacing = 10
        count = 32
        run = plan.run(FIRST_WORD + spacing * count + 40)
        table = list(empty_table())
        table[0] = entry(state_bit(0) | leak_bit(0), state_bit(0), {0: 1})
        table[1] = entry(state_bit(0) | leak_bit(0), leak_bit(0), {1: 2})
        plan.set_table(0, table)
        intents = []
        for index in range(count):
            word = FIRST_WORD + spacing * index
            early, late = sorted(rng.sample(range(8), 2))
            first_state = index % 2 == 0
            # The wait's sample lies between the two closes, or before both
            wait_offset = rng.randrange(early + 1, late + 1) if index % 4 < 2 else rng.randrange(0, early + 1)
            run.result(0, word, early, first_state, not first_state)
            run.result(0, word, late, not first_state, first_state)
            channel = run.channel(word, word + HANDOFF)
            wait = run.wait(channel, word, wait_offset, 1, 0, 1, timeout=2)
            # The later close leaves state and leak swapped against the earlier one
            intents.append((wait, "taken", 1 if first_state else 0, word))

        await self.run_plan(plan, expected_arms(intents))
        print(f"two_in_word: {count} words with two closes of one tone, later close won")


@pyuvm.test()
class test_two_results_one_word(BranchTest):
    """Two closes of one tone in one word: the higher offset, the one delivered, sets the vector."""

    sequence = TwoResultsOneWordSequence


class ManyResultsOneWordSequence(BranchSequence):
    async def body(self):
        plan = Plan("many_in_word", N_TONES, N_DRIVE, seed=115)
        rng = random.Random(215)
        plan.idle(5)
        spacing = 10
        count = 24
        run = plan.run(FIRST_WORD + spacing * count + 40)
        table = list(empty_table())
        table[0] = entry(state_bit(0) | leak_bit(0), state_bit(0), {0: 1})
        table[1] = entry(state_bit(0) | leak_bit(0), leak_bit(0), {1: 2})
        plan.set_table(0, table)
        intents = []
        for index in range(count):
            word = FIRST_WORD + spacing * index
            offsets = sorted(rng.sample(range(8), rng.randint(3, 8)))
            final_state = rng.random() < 0.5
            for offset in offsets[:-1]:
                # Earlier closes carry the opposite bits, so a wrong pick shows
                run.result(0, word, offset, not final_state, final_state)
            run.result(0, word, offsets[-1], final_state, not final_state)
            wait_offset = rng.randrange(0, offsets[-1] + 1)
            channel = run.channel(word, word + HANDOFF)
            wait = run.wait(channel, word, wait_offset, 1, 0, 1, timeout=2)
            intents.append((wait, "taken", 0 if final_state else 1, word))

        await self.run_plan(plan, expected_arms(intents))
        print(f"many_in_word: {count} words with three to eight closes of one tone, last close won")


@pyuvm.test()
class test_many_results_one_word(BranchTest):
    """Three to eight closes of one tone in one word: the last one decides, and the arm counts
    the tone from its own sample."""

    sequence = ManyResultsOneWordSequence


class EmptyMaskSequence(BranchSequence):
    async def body(self):
        plan = Plan("empty_mask", N_TONES, N_DRIVE, seed=104)
        plan.idle(5)
        run = plan.run(400)
        table = list(empty_table())
        other = 1 % N_TONES
        table[0] = entry(state_bit(other), state_bit(other), {0: 4})
        table[1] = entry(0, 0, {1: 5})
        if ABSENT:
            absent = N_TONES
            table[2] = entry(state_bit(absent), state_bit(absent), {2: 6})
            table[3] = entry(state_bit(absent) | leak_bit(absent), 0, {3: 7})
        plan.set_table(0, table)
        intents = []

        # The vector after word T holds the close in word T and not the one after it
        word = 40
        run.result(other, word, 7, True)
        run.result(other, word + 1, 0, False)
        channel = run.channel(word, word + HANDOFF)
        wait = run.wait(channel, word, 5, 0, 0, 0, timeout=4, label="empty")
        intents.append((wait, "taken", 0, word))

        # A zero timeout still decides on the wait's own word
        word = 80
        run.result(other, word - 3, 2, True)
        channel = run.channel(word, word + HANDOFF)
        wait = run.wait(channel, word, 0, 0, 0, 0, timeout=0, label="zero timeout")
        intents.append((wait, "taken", 0, word))

        if ABSENT:
            word = 120
            channel = run.channel(word, word + HANDOFF)
            wait = run.wait(channel, word, 3, ABSENT, 2, 2, timeout=4, label="absent tones only")
            intents.append((wait, "not taken", None, word))

            word = 160
            run.result(0, word + 3, 1, True)
            channel = run.channel(word, word + 3 + HANDOFF)
            wait = run.wait(channel, word, 6, ABSENT | 1, 2, 3, timeout=10, label="absent and tone 0")
            intents.append((wait, "taken", 3, word + 3))

            word = 200
            channel = run.channel(word, word + HANDOFF)
            wait = run.wait(channel, word, 0, 1 << 15, 1, 3, timeout=4, label="tone 15 absent")
            intents.append((wait, "taken", 1, word))
        else:
            print("empty_mask: every tone is present in this build, absent-tone cases not run")

        await self.run_plan(plan, expected_arms(intents))
        print(f"empty_mask: {len(intents)} arms decided on the wait's word")


@pyuvm.test()
class test_empty_mask(BranchTest):
    """Empty and absent-tone masks are satisfied at the wait's own word."""

    sequence = EmptyMaskSequence


def pattern_vector(pattern):
    """Vector with tone states from pattern bits 0 to 3 and leak flags from bits 4 to 7."""
    vector = 0
    for tone in range(4):
        if pattern >> tone & 1:
            vector |= state_bit(tone)
        if pattern >> (4 + tone) & 1:
            vector |= leak_bit(tone)
    return vector


PATTERN_MASK = pattern_vector(0xFF)


def pattern_of(index):
    return (37 * index + 11) & 0xFF


def set_vector(run, word, offset, pattern, rng):
    """Results that make the vector after word equal pattern, tone 0 closing last."""
    for tone in (1, 2, 3):
        run.result(tone, word - 2, rng.randrange(8), pattern >> tone & 1, pattern >> (4 + tone) & 1)
    run.result(0, word, offset, pattern & 1, pattern >> 4 & 1)


class EntrySelectionSequence(BranchSequence):
    async def body(self):
        assert N_TONES >= 4
        plan = Plan("entries", N_TONES, N_DRIVE, seed=105)
        rng = random.Random(205)
        plan.idle(5)
        spacing = 10
        unique = list(empty_table())
        for index in range(TABLE_ENTRIES):
            unique[index] = entry(
                PATTERN_MASK, pattern_vector(pattern_of(index)), {index % N_DRIVE: index % 16}
            )
        plan.set_table(0, unique)

        cases = [(index, 0, 63, index) for index in range(TABLE_ENTRIES)]
        for index in (0, 1, 31, 62, 63, rng.randrange(2, 61)):
            cases += [(index, index, 63, index), (index, 0, index, index), (index, index, index, index)]
            if index < 63:
                cases.append((index, index + 1, 63, None))
            if index > 0:
                cases.append((index, 0, index - 1, None))
        cases += [(30, 40, 20, None), (63, 63, 0, None), (0, 1, 0, None)]

        several = list(empty_table())
        for index in (3, 9, 17, 40, 63):
            several[index] = entry(0, rng.getrandbits(32), {index % N_DRIVE: index % 16})
        several[5] = entry(0, 0, {0: 1}, enable=False)
        for index in (0, 1, 2, 4):
            several[index] = entry(PATTERN_MASK, pattern_vector(pattern_of(99)), {1: 2})
        several_cases = [
            (0, 63, 3),
            (4, 63, 9),
            (5, 5, None),
            (5, 9, 9),
            (10, 63, 17),
            (18, 39, None),
            (41, 62, None),
            (41, 63, 63),
            (63, 63, 63),
            (0, 2, None),
            (9, 3, None),
        ]

        phase_words = spacing * (len(cases) + len(several_cases)) + 100
        run = plan.run(FIRST_WORD + phase_words + 80)
        intents = []
        word = FIRST_WORD
        for vector_index, first, last, winner in cases:
            offset = rng.randrange(8)
            close = word + 1
            set_vector(run, close, rng.randrange(8), pattern_of(vector_index), rng)
            channel = run.channel(word, close + HANDOFF)
            wait = run.wait(channel, word, offset, 1, first, last, timeout=3)
            intents.append((wait, "taken" if winner is not None else "not taken", winner, close))
            word += spacing

        word += 60
        run.table(word - 40, several)
        for first, last, winner in several_cases:
            close = word + 1
            set_vector(run, close, rng.randrange(8), pattern_of(rng.randrange(100, 256)), rng)
            channel = run.channel(word, close + HANDOFF)
            wait = run.wait(channel, word, rng.randrange(8), 1, first, last, timeout=3)
            intents.append((wait, "taken" if winner is not None else "not taken", winner, close))
            word += spacing

        await self.run_plan(plan, expected_arms(intents))
        print(
            f"entries: {len(cases)} arms on a table of 64 distinct entries, "
            f"{len(several_cases)} on a table with several matches and a disabled entry"
        )


@pyuvm.test()
class test_entry_selection(BranchTest):
    """Every entry matching, range edges, first match, empty ranges and disabled entries."""

    sequence = EntrySelectionSequence


class TimeoutDeadlineSequence(BranchSequence):
    async def body(self):
        plan = Plan("timeout", N_TONES, N_DRIVE, seed=106)
        rng = random.Random(206)
        plan.idle(5)
        run = plan.run(2600)
        table = list(empty_table())
        table[0] = entry(state_bit(0), state_bit(0), {0: 9})
        table[1] = entry(0, 0, {1: 10})
        plan.set_table(0, table)

        intents = []
        word = FIRST_WORD
        for timeout in (0, 1, 5, 37, 1000):
            for late in (False, True):
                offset = rng.randrange(8)
                channel, word = place(run, word, timeout + 1 + HANDOFF)
                deadline = word + timeout
                close = deadline + int(late)
                close_offset = rng.randrange(offset, 8) if close == word else rng.randrange(8)
                state = rng.random() < 0.5
                run.result(0, close, close_offset, state)
                label = f"timeout {timeout} close {'after' if late else 'on'} deadline"
                wait = run.wait(channel, word, offset, 1, 0, 1, timeout=timeout, label=label)
                if late:
                    intents.append((wait, "timeout", None, None))
                else:
                    intents.append((wait, "taken", 0 if state else 1, close))
                word = close + 6

        channel, word = place(run, word, 3 + HANDOFF)
        wait = run.wait(channel, word, 2, 1, 0, 1, timeout=3, label="no result")
        intents.append((wait, "timeout", None, None))
        word += 10

        channel, word = place(run, word, 4 + HANDOFF)
        run.result(0, word + 4, 0, True)
        wait = run.wait(channel, word, 7, 1, 0, 1, timeout=0xFFFF, label="largest timeout")
        intents.append((wait, "taken", 0, word + 4))

        await self.run_plan(plan, expected_arms(intents))
        print(f"timeout: {len(intents)} arms, deadline cases for timeouts 0, 1, 5, 37 and 1000 words")


@pyuvm.test()
class test_timeout_deadline(BranchTest):
    """Satisfaction on the deadline word decides, one word later times out."""

    sequence = TimeoutDeadlineSequence


class ParallelArmsSequence(BranchSequence):
    async def body(self):
        plan = Plan("parallel", N_TONES, N_DRIVE, seed=107)
        rng = random.Random(207)
        plan.idle(5)
        run = plan.run(300)
        table = list(empty_table())
        for channel in range(N_DRIVE):
            table[channel] = entry(0, 0, {(channel + 1) % N_DRIVE: channel})
            tone = channel % N_TONES
            table[32 + channel] = entry(
                state_bit(tone), state_bit(tone), {N_DRIVE - 1 - channel: 15 - channel}
            )
        plan.set_table(0, table)
        intents = []

        # Same wait on every arm
        word = 40
        run.result(0, word + 1, 4, True)
        run.result(1 % N_TONES, word + 2, 3, True)
        for channel in range(N_DRIVE):
            wait = run.wait(channel, word, 2, 0b11, channel, channel, timeout=4)
            intents.append((wait, "taken", channel, word + 2))

        # Different words, offsets and masks, satisfied in one word
        satisfied = 120
        for tone in range(N_TONES):
            run.result(tone, satisfied, rng.randrange(8), rng.random() < 0.5)
        for channel in range(N_DRIVE):
            tone = channel % N_TONES
            mask = state_bit(tone) | state_bit((channel + 3) % N_TONES)
            word = satisfied - 1 - channel % 5
            index = 32 + channel
            wait = run.wait(channel, word, rng.randrange(8), mask, index, index, timeout=10)
            intents.append((wait, None, None, satisfied))

        def intent(reference):
            for wait, kind, index, close in intents:
                if kind is None:
                    arm = [a for a in reference.arms if a.wait is wait][0]
                    assert arm.satisfied == close, f"test intent: {arm.describe()}"
                else:
                    expect_arm(reference, wait, kind, index, close)

        board, _ = await self.run_plan(plan, intent)
        for close in (42, satisfied):
            cycle = run.cycle(close + HANDOFF)
            seen = board.observed.get(cycle)
            count = len(seen.outcomes) if seen else 0
            assert count == N_DRIVE, f"parallel: {count} outcomes in the cycle of word {close + HANDOFF}"
            print(
                f"parallel: {count} outcomes and {len(seen.starts)} starts "
                f"in the cycle of word {close + HANDOFF}"
            )


@pyuvm.test()
class test_parallel_arms(BranchTest):
    """Every arm satisfied in one word resolves in the same cycle on the same vector."""

    sequence = ParallelArmsSequence


class CollisionSequence(BranchSequence):
    async def body(self):
        plan = Plan("collision", N_TONES, N_DRIVE, seed=108)
        plan.idle(5)
        run = plan.run(400)
        last = N_DRIVE - 1
        table = list(empty_table())
        table[10] = entry(0, 0, {2: 7, 1: 1})
        table[3] = entry(0, 0, {2: 11})
        table[20] = entry(0, 0, {0: 12})
        table[4] = entry(0, 0, {0: 6, 3: 2})
        table[30] = entry(0, 0, {3: 1})
        table[31] = entry(0, 0, {3: 2})
        table[32] = entry(0, 0, {3: 3})
        table[40] = entry(0, 0, {0: 4})
        table[41] = entry(0, 0, {1: 5})
        table[50] = entry(state_bit(0), 0, {2: 8})
        plan.set_table(0, table)
        rounds = [
            ("arms 0 and last, entries 10 and 3", 40, [(0, 10), (last, 3)], {2: 7, 1: 1}, {2}),
            ("arms 1 and 2, entries 20 and 4", 80, [(1, 20), (2, 4)], {0: 12, 3: 2}, {0}),
            ("three arms on channel 3", 120, [(2, 32), (0, 30), (1, 31)], {3: 1}, {3}),
            ("two arms, two channels", 160, [(0, 40), (last, 41)], {0: 4, 1: 5}, set()),
            ("a taken and an untaken arm", 200, [(0, 20), (1, 50)], {0: 12}, set()),
        ]
        intents = []
        for label, word, arms, _, _ in rounds:
            run.result(0, word + 1, 5, True)
            for channel, index in arms:
                wait = run.wait(channel, word, 0, 1, index, index, timeout=4, label=label)
                kind = "not taken" if index == 50 else "taken"
                intents.append((wait, kind, None if index == 50 else index, word + 1))
        # Same channel one word apart is no collision
        run.result(0, 241, 0, True)
        run.result(1, 242, 0, True)
        intents.append((run.wait(0, 240, 0, 1, 10, 10, timeout=4), "taken", 10, 241))
        intents.append((run.wait(1, 240, 0, 2, 3, 3, timeout=4), "taken", 3, 242))

        intent = expected_arms(intents)

        board, _ = await self.run_plan(plan, intent)
        for label, word, _, starts, collisions in rounds:
            seen = board.observed.get(run.cycle(word + 1 + HANDOFF))
            assert dict(seen.starts) == starts and set(seen.collisions) == collisions, label
            print(f"collision: {label}: starts {dict(seen.starts)}, collisions {sorted(seen.collisions)}")


@pyuvm.test()
class test_collision(BranchTest):
    """Two taken arms start one channel: the lower arm wins and a collision is flagged."""

    sequence = CollisionSequence


class TableChangeSequence(BranchSequence):
    async def body(self):
        plan = Plan("table_change", N_TONES, N_DRIVE, seed=109)
        rng = random.Random(209)
        plan.idle(5)
        spacing = 60
        deltas = list(range(-36, 24))
        run = plan.run(FIRST_WORD + spacing * len(deltas) + 60)
        # Both versions match a zero vector, any mix of their fields does not
        versions = [
            Entry(True, state_bit(0), state_bit(1), 0b01, (5, 6) + (0,) * 14),
            Entry(True, state_bit(1), state_bit(0), 0b10, (9, 11) + (0,) * 14),
        ]
        fallback = entry(0, 0, {2: 2})

        def table_with(version):
            table = list(empty_table())
            table[7] = versions[version]
            table[8] = fallback
            return table

        plan.set_table(0, table_with(0))
        arms = []
        for index, delta in enumerate(deltas):
            word = FIRST_WORD + spacing * index
            close = word + 2
            run.result(0, close, rng.randrange(8), False)
            wait = run.wait(0, word, rng.randrange(8), 1, 7, 8, timeout=4, label=f"delta {delta}")
            old = index % 2
            run.table(close + delta, table_with(1 - old))
            arms.append((wait, delta, old, close))

        board, reference = await self.run_plan(plan)
        seen_new = []
        for wait, delta, old, close in arms:
            seen = board.observed.get(run.cycle(close + HANDOFF))
            starts = dict(seen.starts) if seen else {}
            version = 0 if starts == {0: 5} else 1 if starts == {1: 11} else None
            assert version is not None, f"table_change: delta {delta} saw starts {starts}"
            if version != old:
                seen_new.append(delta)
        seen_old = [d for _, d, _, _ in arms if d not in seen_new]
        print(
            f"table_change: {len(arms)} evaluations each saw one whole entry; new entry seen for "
            f"changes at {seen_new} cycles from the close word, old entry for {seen_old}"
        )


@pyuvm.test()
class test_table_change(BranchTest):
    """An entry rewritten around an evaluation is seen whole, old or new."""

    sequence = TableChangeSequence


class AbortedResultsSequence(BranchSequence):
    async def body(self):
        plan = Plan("aborted", N_TONES, N_DRIVE, seed=110)
        plan.idle(5)
        run = plan.run(300)
        table = list(empty_table())
        both = state_bit(0) | state_bit(1)
        table[0] = entry(both | leak_bit(1), both, {0: 3})
        table[1] = entry(0, 0, {1: 4})
        plan.set_table(0, table)
        intents = []

        word = 40
        run.result(1, word - 3, 0, True, False)
        run.result(1, word + 1, 6, False, True, aborted=True)
        run.result(0, word + 1, 2, True, aborted=True)
        run.result(0, word + 4, 5, True)
        wait = run.wait(0, word, 0, 1, 0, 1, timeout=8, label="aborted then valid")
        intents.append((wait, "taken", 0, word + 4))

        word = 100
        run.result(0, word + 1, 0, True, aborted=True)
        run.result(0, word + 2, 7, False, aborted=True)
        wait = run.wait(1, word, 0, 1, 0, 1, timeout=5, label="only aborted")
        intents.append((wait, "timeout", None, None))

        await self.run_plan(plan, expected_arms(intents))
        print("aborted: aborted closes did not satisfy arms and left the vector unchanged")


@pyuvm.test()
class test_aborted_results(BranchTest):
    """Aborted results neither count for an arm nor update the vector."""

    sequence = AbortedResultsSequence


class StopSequence(BranchSequence):
    async def body(self):
        plan = Plan("stop", N_TONES, N_DRIVE, seed=111)
        plan.idle(5)
        stop = 200
        first = plan.run(stop + 1)
        table = list(empty_table())
        table[0] = entry(state_bit(0), state_bit(0), {0: 6})
        table[1] = entry(0, 0, {1: 7})
        plan.set_table(0, table)
        intents = []

        wait = first.wait(0, stop - 30, 0, 1, 0, 1, timeout=100, label="armed at stop")
        first.result(0, stop, 7, True)
        intents.append((wait, "cancelled"))
        wait = first.wait(1, stop - 10, 3, 2, 0, 1, timeout=20, label="in flight")
        first.result(1, stop - 5, 4, True)
        intents.append((wait, "cancelled"))
        wait = first.wait(2, stop - 25, 0, 4, 0, 1, timeout=10, label="outcome before stop")
        first.result(2, stop - 21, 0, True)
        intents.append((wait, "decided"))
        wait = first.wait(3, stop - 24, 0, 8, 0, 1, timeout=10, label="outcome in stop cycle")
        first.result(3, stop - 20, 0, True)
        intents.append((wait, "decided"))
        if N_DRIVE > 4 and N_TONES > 4:
            wait = first.wait(4, stop - 18, 0, 1 << 4, 0, 1, timeout=1, label="timeout after stop")
            intents.append((wait, "cancelled"))
        plan.idle(10)

        second = plan.run(200)
        word = 30
        second.result(0, word + 1, 0, False)
        for channel in range(min(N_DRIVE, 4)):
            wait = second.wait(channel, word, 0, 1, 0, 1, timeout=4, label="second run")
            intents.append((wait, "decided"))

        def intent(reference):
            for wait, kind in intents:
                arm = [a for a in reference.arms if a.wait is wait][0]
                assert arm.kind == kind, f"test intent: {arm.describe()}"

        board, reference = await self.run_plan(plan, intent)
        stop_cycle = first.cycle(stop)
        seen = board.observed.get(stop_cycle)
        delivered = seen is not None and any(channel == 3 for channel, _ in seen.outcomes)
        print(
            f"stop: the outcome registered in the stop cycle was {'delivered' if delivered else 'dropped'} "
            "(either is allowed)"
        )
        late = [c for c in board.observed if stop_cycle < c < second.first_cycle]
        assert not late, f"stop: outputs after the stop cycle in cycles {late}"
        print("stop: no outputs after the stop cycle, cancelled arms left their channels free")


@pyuvm.test()
class test_stop(BranchTest):
    """STOP cancels armed waits and outcomes in flight, the next run starts clean."""

    sequence = StopSequence


class StartClearsVectorSequence(BranchSequence):
    async def body(self):
        plan = Plan("start_clear", N_TONES, N_DRIVE, seed=112)
        plan.idle(5)
        first = plan.run(120)
        all_bits = PRESENT | (PRESENT << 16)
        table = list(empty_table())
        table[0] = entry(all_bits, 0, {0: 1})
        table[1] = entry(all_bits, state_bit(2) | leak_bit(2), {1: 2})
        table[2] = entry(0, 0, {2: 3})
        plan.set_table(0, table)
        for tone in range(N_TONES):
            first.result(tone, 40 + tone % 8, tone % 8, True, True)
        wait = first.wait(0, 60, 0, 0, 0, 2, timeout=4, label="first run, all ones")
        intents = [(wait, "taken", 2, 60)]
        plan.idle(7)

        second = plan.run(150)
        wait = second.wait(0, 20, 0, 0, 0, 2, timeout=4, label="empty mask after START")
        intents.append((wait, "taken", 0, 20))
        second.result(2, 61, 3, True, True)
        wait = second.wait(1, 60, 0, state_bit(2), 0, 2, timeout=4, label="tone 2 after START")
        intents.append((wait, "taken", 1, 61))

        await self.run_plan(plan, expected_arms(intents))
        print("start_clear: the second run's vector held only its own results")


@pyuvm.test()
class test_start_clears_vector(BranchTest):
    """START clears the result vector of the previous run."""

    sequence = StartClearsVectorSequence


def random_entry(rng):
    if rng.random() < 0.1:
        return entry(0, 0, {}, enable=False)
    mask = 0
    for _ in range(rng.choice((0, 1, 1, 2, 2, 3))):
        tone = rng.randrange(N_TONES + (1 if ABSENT else 0))
        mask |= leak_bit(tone) if rng.random() < 0.3 else state_bit(tone)
    starts = {c: rng.randrange(16) for c in range(N_DRIVE) if rng.random() < 0.3}
    return entry(mask, rng.getrandbits(32), starts, enable=rng.random() < 0.9)


class RandomSequence(BranchSequence):
    async def body(self):
        plan = Plan("random", N_TONES, N_DRIVE, seed=113)
        plan.junk = True
        rng = random.Random(213)
        plan.idle(5)
        arm_count = 0
        for run_index in range(6):
            words = 900
            run = plan.run(words)
            table = [random_entry(rng) for _ in range(TABLE_ENTRIES)]
            plan.set_table(run.first_cycle, table)
            for change in range(4):
                table = list(table)
                for _ in range(rng.randrange(1, 6)):
                    table[rng.randrange(TABLE_ENTRIES)] = random_entry(rng)
                plan.set_table(run.cycle(150 + 200 * change + rng.randrange(40)), table)

            for word in range(words):
                for tone in range(N_TONES):
                    if rng.random() < 0.12:
                        offsets = sorted(rng.sample(range(8), 2 if rng.random() < 0.2 else 1))
                        for offset in offsets:
                            # The unit sees only a word's last close. An aborted close shares its
                            # word with a valid one only on the stop word, where every outcome is
                            # cancelled, so here an aborted close stands alone in its word.
                            state, leak, aborted = (rng.random() < 0.5, rng.random() < 0.3,
                                                    rng.random() < 0.05)
                            run.result(
                                tone, word, offset, state, leak,
                                aborted=aborted and len(offsets) == 1, truncated=rng.random() < 0.05,
                            )

            for channel in range(N_DRIVE):
                word = 16 + rng.randrange(20)
                while True:
                    timeout = rng.choice((0, 1, 3, 8, 12, 20, 40, 100))
                    if word - CMD_LEAD >= words - 1:
                        break
                    tones = rng.choice((0, 1, 1, 2, 3, N_TONES))
                    mask = 0
                    for tone in rng.sample(range(N_TONES), min(tones, N_TONES)):
                        mask |= 1 << tone
                    if ABSENT and rng.random() < 0.2:
                        mask |= ABSENT & rng.getrandbits(16)
                    first = rng.randrange(TABLE_ENTRIES)
                    if rng.random() < 0.2:
                        last = rng.randrange(TABLE_ENTRIES)
                    else:
                        last = rng.randrange(first, TABLE_ENTRIES)
                    run.wait(channel, word, rng.randrange(8), mask, first, last, timeout=timeout)
                    arm_count += 1
                    word += timeout + HANDOFF + CMD_LEAD + 1 + rng.randrange(6)
            plan.idle(rng.randrange(1, 12))

        print(f"random: {arm_count} waits over {len(plan.runs)} runs")
        board, reference = await self.run_plan(plan)
        wrong = []
        for arm, count in board.outcomes_per_arm(reference):
            if arm.kind == "cancelled":
                allowed = {0}
            elif arm.optional:
                allowed = {0, 1}
            else:
                allowed = {1}
            if count not in allowed:
                wrong.append(f"{arm.describe()}: {count} outcomes")
        assert not wrong, f"random: {wrong[:5]}"
        outcomes = sum(len(s.outcomes) for s in board.observed.values())
        expected = sum(1 for a in reference.arms if a.outcome_cycle is not None and not a.optional)
        optional = sum(1 for a in reference.arms if a.optional)
        assert expected <= outcomes <= expected + optional
        print(
            f"random: {outcomes} outcomes seen for {expected} arms with an outcome and "
            f"{optional} open ones"
        )


@pyuvm.test()
class test_random(BranchTest):
    """Random arms, results, tables and stops against the reference."""

    sequence = RandomSequence
