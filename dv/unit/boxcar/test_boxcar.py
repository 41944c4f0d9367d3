"""Boxcar integrator tests."""

import numpy as np

from boxcar_bench import Plan
from boxcar_env import BoxcarTest, test
from boxcar_ref import MAX_LENGTH, PRODUCT_LIMIT, SAMPLES_PER_WORD


def expect(run, checks):
    """Assert that the reference gives the windows of a run the ends and flags a test intends."""
    by_start = {w.start: w for w in run.windows}
    for start, (end, truncated, aborted) in checks.items():
        window = by_start[start]
        got = (window.end, window.truncated, window.aborted)
        assert got == (end, truncated, aborted), f"test intent: window at {start} gives {got}"


@test()
class BackToBackFourTest(BoxcarTest):
    """Two 4-sample windows at samples 800 and 804 give two results."""

    def make_plan(self):
        plan = Plan("back_to_back_four", seed=11)
        plan.idle(3)
        self.run = plan.run({800: 4, 804: 4}, stop_word=110)
        return plan

    def intent(self, plan, reference):
        expect(self.run, {800: (803, False, False), 804: (807, False, False)})


@test()
class EightSingleSamplesTest(BoxcarTest):
    """Eight one-sample windows fill one word, at the start of the run and later."""

    def make_plan(self):
        plan = Plan("eight_single_samples", seed=12)
        plan.idle(2)
        self.starts = {8 * 40 + offset: 1 for offset in range(8)}
        self.starts.update({offset: 1 for offset in range(8)})
        self.run = plan.run(self.starts, stop_word=45)
        return plan

    def intent(self, plan, reference):
        expect(self.run, {s: (s, False, False) for s in self.starts})


@test()
class CarriedThenSinglesTest(BoxcarTest):
    """A window carried from earlier words closes on sample 0, then seven one-sample windows."""

    def make_plan(self):
        plan = Plan("carried_then_singles", seed=13)
        plan.idle(2)
        word = self.word = 30
        starts = {8 * word - 21: 22}
        starts.update({8 * word + offset: 1 for offset in range(1, 8)})
        # The same after a window that spans exactly one word boundary
        starts.update({8 * (word + 3) - 1: 2})
        starts.update({8 * (word + 3) + offset: 1 for offset in range(1, 8)})
        self.run = plan.run(starts, stop_word=word + 6)
        return plan

    def intent(self, plan, reference):
        word = self.word
        expect(self.run, {8 * word - 21: (8 * word, False, False),
                          8 * (word + 3) - 1: (8 * (word + 3), False, False)})


@test()
class EveryLengthTest(BoxcarTest):
    """Every length 1 to 16 back to back over many words, mixed with long windows."""

    def make_plan(self):
        plan = Plan("every_length", seed=14)
        plan.idle(2)
        starts = {}
        sample = 3
        longs = [MAX_LENGTH, 17, 1000, 4095, 8, 65535, 9, 12345]
        for round_index in range(4):
            for length in range(1, 17):
                starts[sample] = length
                sample += length
            for length in (range(16, 0, -1) if round_index % 2 else range(1, 17)):
                starts[sample] = length
                sample += length
            for length in longs[2 * round_index:2 * round_index + 2]:
                starts[sample] = length
                sample += length
        self.starts = starts
        self.run = plan.run(starts, stop_word=sample // SAMPLES_PER_WORD + 3)
        return plan

    def intent(self, plan, reference):
        assert not any(w.truncated or w.aborted for w in self.run.windows)
        assert len(self.run.windows) == len(self.starts)


@test()
class TruncationTest(BoxcarTest):
    """Cuts inside one word, by a start on sample 0 of the next word, and of a long window."""

    def make_plan(self):
        plan = Plan("truncation", seed=15)
        plan.idle(2)
        starts = {
            # Inside word 10: 81 cut by 83, which is cut by 86
            81: 6, 83: 10, 86: 2,
            # Sample 0 of word 21 cuts the window from 165 at offset 7 of word 20
            165: 20, 168: 3,
            # A long window cut several words later, on sample 0 and on sample 5
            240: 5000, 320: 4, 400: 3000, 533: 1,
            # Back to back on the boundary is no cut
            600: 8, 608: 1,
            # A chain of cuts over every sample of one word
            703: 9, 704: 9, 705: 9, 706: 9, 707: 9, 708: 9, 709: 9, 710: 9, 711: 9,
        }
        self.run = plan.run(starts, stop_word=100)
        return plan

    def intent(self, plan, reference):
        expect(self.run, {
            81: (82, True, False), 83: (85, True, False), 86: (87, False, False),
            165: (167, True, False), 240: (319, True, False), 400: (532, True, False),
            600: (607, False, False), 703: (703, True, False), 711: (719, False, False)})


@test()
class StopInBurstTest(BoxcarTest):
    """STOP in the middle of a burst aborts the open window alone and drops later starts."""

    def make_plan(self):
        plan = Plan("stop_in_burst", seed=16)
        plan.idle(2)
        stop = self.stop = 50
        starts = {8 * stop + offset: 1 for offset in range(0, 6)}
        starts[8 * stop + 6] = 30
        # Starts after the stop word, some already delivered when STOP arrives
        starts.update({8 * (stop + 1) + offset: 1 for offset in range(8)})
        starts[8 * (stop + 5) + 2] = 4
        starts[8 * (stop + 20)] = 4
        self.first = plan.run(starts, stop_word=stop)
        # A window that ends on the last sample of the stop word ends normally
        self.second = plan.run({8 * 3 + 4: 4, 8 * 4 + 1: 100, 8 * 6 + 7: 1}, stop_word=6)
        self.third = plan.run({8 * 2 + 7: 1, 8 * 2 + 3: 5}, stop_word=2)
        return plan

    def intent(self, plan, reference):
        stop = self.stop
        expect(self.first, {8 * stop + 6: (8 * stop + 7, False, True)})
        expect(self.second, {8 * 4 + 1: (8 * 6 + 6, True, False),
                             8 * 6 + 7: (8 * 6 + 7, False, False)})
        expect(self.third, {8 * 2 + 3: (8 * 2 + 6, True, False)})
        assert len(self.first.windows) == 7 and reference.aborted == 1


@test()
class StopInPrerollTest(BoxcarTest):
    """STOP in the pre-roll opens no window, and the next run numbers its windows from 0."""

    def make_plan(self):
        plan = Plan("stop_in_preroll", seed=21)
        plan.idle(2)
        self.first = plan.run({0: 4, 3: 1, 9: 20}, stop_word=-3)
        self.second = plan.run({1: 3, 6: 9}, stop_word=4)
        return plan

    def intent(self, plan, reference):
        assert not self.first.windows and [w.seq for w in self.second.windows] == [0, 1]


@test()
class FullScaleLongestTest(BoxcarTest):
    """Full-scale products over the longest window reach 2^46 exactly."""

    def make_plan(self):
        plan = Plan("full_scale_longest", seed=17)
        plan.idle(2)

        def full(samples, sign):
            return (np.full(samples, sign * PRODUCT_LIMIT),
                    np.full(samples, -sign * PRODUCT_LIMIT))

        self.first = plan.run({5: MAX_LENGTH}, stop_word=MAX_LENGTH // 8 + 2,
                              products=lambda n: full(n, 1))
        self.second = plan.run({0: MAX_LENGTH, MAX_LENGTH: MAX_LENGTH},
                               stop_word=MAX_LENGTH // 8 * 2 + 1,
                               products=lambda n: full(n, -1))
        return plan

    def intent(self, plan, reference):
        window = self.first.windows[0]
        assert window.i == 1 << 46 and window.q == -(1 << 46)
        assert all(w.i == -(1 << 46) and w.q == 1 << 46 for w in self.second.windows)


@test()
class StartAfterResetTest(BoxcarTest):
    """A run that starts in the first cycle after reset, with a window on sample 0."""

    def make_plan(self):
        plan = Plan("start_after_reset", seed=18)
        self.run = plan.run({0: 1, 1: 7, 8: 16, 24: 3}, stop_word=5)
        return plan

    def intent(self, plan, reference):
        assert self.run.first_cycle == 0
        expect(self.run, {0: (0, False, False)})


@test()
class ResetMidRunTest(BoxcarTest):
    """A reset while windows are open and results are on their way, then a run at once."""

    def make_plan(self):
        plan = Plan("reset_mid_run", seed=22)
        plan.idle(2)
        starts = {5: 3, 8: 1, 9: 1, 10: 400}
        starts.update({8 * 60 + offset: 1 for offset in range(8)})
        # One result still in the pipeline and one window open when the reset comes
        starts.update({8 * 61 + 2: 2, 8 * 62 + 5: 30, 8 * 69 + 3: 1000})
        self.first = plan.run(starts, stop_word=200, reset_word=70)
        self.second = plan.run({0: 1, 1: 16, 17: 3, 20: 100}, stop_word=30)
        return plan

    def intent(self, plan, reference):
        assert reference.windows == len(self.first.windows) - 2 + len(self.second.windows)
        assert [w.seq for w in self.second.windows] == [0, 1, 2, 3]


@test()
class SumsNearZeroTest(BoxcarTest):
    """Small products make sums that cross zero, so carries run through whole slices."""

    def make_plan(self):
        plan = Plan("sums_near_zero", seed=19)
        plan.idle(2)
        rng = plan.rng
        starts = {}
        sample = 1
        while sample < 8 * 3000:
            length = rng.choice([rng.randint(1, 8), rng.randint(9, 40), rng.randint(41, 200)])
            starts[sample] = length
            sample += length + rng.choice([0, 0, 0, 1, 5])

        def small(samples):
            return (plan.np_rng.integers(-3, 4, samples), plan.np_rng.integers(-3, 4, samples))

        plan.run(starts, stop_word=3001, products=small)
        return plan


@test()
class SequenceWrapTest(BoxcarTest):
    """Window numbers wrap at 2^16 within a run and restart at 0 in the next run."""

    def make_plan(self):
        plan = Plan("sequence_wrap", seed=20)
        plan.idle(2)
        self.count = (1 << 16) + 700
        starts = {}
        sample = 0
        for index in range(self.count):
            length = 1 if index % 3 else 2
            starts[sample] = length
            sample += length
        self.first = plan.run(starts, stop_word=sample // SAMPLES_PER_WORD + 1)
        self.second = plan.run({8 * 2 + 5: 9, 8 * 3 + 6: 1}, stop_word=5)
        return plan

    def intent(self, plan, reference):
        assert self.first.windows[-1].seq == (self.count - 1) % (1 << 16)
        assert self.second.windows[0].seq == 0


def random_length(rng):
    pick = rng.random()
    if pick < 0.6:
        return rng.randint(1, 16)
    if pick < 0.9:
        return rng.randint(17, 300)
    if pick < 0.98:
        return rng.randint(301, 5000)
    return rng.randint(5001, MAX_LENGTH)


def random_starts(rng, words, mode):
    """A random window program: at most eight starts per word, any lengths."""
    starts = {}
    limit = SAMPLES_PER_WORD * words
    if mode == "subsets":
        # Any set of offsets in a word, on a random share of the words
        share = rng.choice([0.1, 0.3, 0.8])
        for word in range(words):
            if rng.random() < share:
                for offset in range(SAMPLES_PER_WORD):
                    if rng.random() < 0.5:
                        length = rng.randint(1, 12) if rng.random() < 0.8 else random_length(rng)
                        starts[SAMPLES_PER_WORD * word + offset] = length
        return starts
    sample = rng.randrange(8)
    while sample < limit:
        length = random_length(rng)
        starts[sample] = length
        if mode == "back to back":
            gap = length
        elif mode == "dense":
            gap = rng.choice([1, 1, 1, 2, 3, length, length + 1, rng.randint(1, 40)])
        else:
            gap = rng.choice([1, 2, 5, length, length + rng.randint(1, 20), rng.randint(1, 400)])
        sample += max(1, min(gap, 5000))
    return starts


@test()
class RandomProgramsTest(BoxcarTest):
    """Random window programs with random STOP, from 40 fixed seeds, several runs each."""

    SEEDS = range(1001, 1041)
    MODES = ["back to back", "dense", "mixed", "subsets"]

    def make_plan(self):
        plan = Plan("random_programs", seed=1000)
        for seed in self.SEEDS:
            plan.reseed(seed)
            rng = plan.rng
            plan.idle(rng.randint(0, 5))
            for _ in range(rng.randint(2, 4)):
                words = rng.randint(20, 1500)
                starts = random_starts(rng, words, rng.choice(self.MODES))
                # STOP at the end of the program, in the middle of it or in the pre-roll
                stop_word = words + 3 if rng.random() < 0.3 else rng.randint(-16, words)
                small = None
                if rng.random() < 0.3:
                    def small(samples, generator=plan.np_rng):
                        return (generator.integers(-5, 6, samples),
                                generator.integers(-5, 6, samples))
                plan.run(starts, stop_word=stop_word, products=small)
                plan.idle(rng.randint(0, 3))
        return plan
