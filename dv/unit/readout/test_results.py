"""Result path unit tests: close vectors in, fixed results and ordered records out."""

import random

import pyuvm

from readout_bench import DiscCfg, random_cfg
from results_bench import COMMIT_NEW, COMMIT_OLD, LIVE_DELAY, SAMPLES_PER_WORD, TAG_MASK, ResultsRun
from results_env import ResultsSequence, ResultsTest


def random_offsets(rng, count):
    return rng.sample(range(SAMPLES_PER_WORD), count)


class EightClosesInOneWordSequence(ResultsSequence):
    async def body(self):
        rng = random.Random(201)
        run = ResultsRun("eight_closes", 400, 1000)
        run.set_cfg(0, random_cfg(rng))
        word = 20
        for pattern in ([0, 1, 2, 3, 4, 5, 6, 7], [0, 1, 2, 3, 4, 5, 6, 7], [7], [0],
                        [3, 7], [0, 2, 4, 6], [1, 2, 3, 4, 5, 6, 7], [5]):
            run.add_word(word, pattern, rng)
            word += 12
        # Two full words as close as the bound allows, the second with flags
        run.add_word(word, range(8), rng)
        run.add_word(word + 7, range(8), rng, flags=lambda o: (int(o == 3), int(o == 7)))
        print("eight_closes: full words, partial words and flags")
        await self.run_one("eight_closes", run)


@pyuvm.test()
class test_eight_closes_in_one_word(ResultsTest):
    """Eight one-sample closes in one word, a carried close and seven, and single closes."""

    sequence = EightClosesInOneWordSequence


class BurstsAtTheBoundSequence(ResultsSequence):
    async def body(self):
        rng = random.Random(202)
        words = 3000
        run = ResultsRun("bursts", words, TAG_MASK + 1 - 1500)
        for cycle in range(0, words, 37):
            run.set_cfg(cycle, random_cfg(rng))
        for word in range(16, words - 40):
            room = SAMPLES_PER_WORD
            while room and not run.bound.fits(word, room):
                room -= 1
            if room == 0:
                continue
            choice = rng.random()
            if choice < 0.25:
                count = room
            elif choice < 0.5:
                count = 0
            else:
                count = rng.randint(1, room)
            if count:
                run.add_word(word, random_offsets(rng, count), rng)
        print(f"bursts: {sum(run.counts.values())} closes in {len(run.counts)} words")
        board = await self.run_one("bursts", run)
        print(f"bursts: {board.checked} records checked")


@pyuvm.test()
class test_bursts_at_the_bound(ResultsTest):
    """Random closes up to the bound, random sets changing under traffic, tags wrapping."""

    sequence = BurstsAtTheBoundSequence


class CommitAroundBurstSequence(ResultsSequence):
    async def body(self):
        rng = random.Random(203)
        spacing = 100
        delays = list(range(-24, 41))
        words = 40 + spacing * len(delays)
        run = ResultsRun("commit_burst", words, 5000)
        # The two sets disagree on the state of nearly every result
        first = DiscCfg(10, 90000, 30000, 0, 1 << 35)
        second = DiscCfg(10, -90000, -30000, 0, -(1 << 35))
        run.set_cfg(0, first)
        current = first
        required = {"old": 0, "new": 0, "either": 0}
        word = 30
        for delay in delays:
            # Eight closes in the burst word, three more in the next, the most the bound allows
            run.add_word(word, range(8), rng)
            run.add_word(word + 1, [1, 4, 6], rng)
            commit = word + delay
            following = second if current == first else first
            run.set_cfg(commit + LIVE_DELAY, following)
            current = following
            for close_word in (word, word + 1):
                if close_word <= commit - COMMIT_OLD:
                    required["old"] += 1
                elif close_word >= commit + COMMIT_NEW:
                    required["new"] += 1
                else:
                    required["either"] += 1
            word += spacing
        print(f"commit_burst: {len(delays)} bursts, close words needing the old set "
              f"{required['old']}, the new set {required['new']}, either {required['either']}")
        board = await self.run_one("commit_burst", run)
        print(f"commit_burst: {board.checked} records checked")


@pyuvm.test()
class test_commit_around_burst(ResultsTest):
    """A set change in each cycle from 24 before to 40 after a burst of eight closes."""

    sequence = CommitAroundBurstSequence


class SaturationBoundariesSequence(ResultsSequence):
    async def body(self):
        rng = random.Random(204)
        limit = 1 << 23
        values = [limit - 1, limit, 2 * limit - 1, 2 * limit, 1 << 40, -limit, -limit - 1,
                  -2 * limit, -2 * limit - 1, -(1 << 40), 0, -1]
        spacing = 60
        groups = []
        for shift in range(32):
            for part in ("i", "q"):
                groups.append((shift, part))
        run = ResultsRun("saturation", 40 + spacing * len(groups), 3000)
        cases = 0
        for index, (shift, part) in enumerate(groups):
            amount = min(shift, 24)
            # A 1 on the tested part: state is P at the top of the range, leak is P above the bottom
            cfg = DiscCfg(shift, int(part == "i"), int(part == "q"), limit - 2, -limit)
            word = 30 + spacing * index
            run.set_cfg(0 if index == 0 else word - 20, cfg)
            sums = []
            for value in values:
                scaled = value * (1 << amount) + rng.randrange(1 << amount)
                if not -(1 << 47) <= scaled < (1 << 47):
                    continue
                other = rng.randrange(-(1 << 47), 1 << 47)
                sums.append((scaled, other) if part == "i" else (other, scaled))
            # Three closes in each of four words, so some take the fixed path and some the serial
            for group in range(0, len(sums), 3):
                chunk = sums[group : group + 3]
                offsets = sorted(rng.sample(range(8), len(chunk)))
                run.add_sums(word + group // 3 * 2, [(o, i, q) for o, (i, q) in zip(offsets, chunk)])
                cases += len(chunk)
        print(f"saturation: {cases} closes over shifts 0 to 31 on I and on Q")
        board = await self.run_one("saturation", run)
        print(f"saturation: {board.checked} records checked")



@pyuvm.test()
class test_saturation_boundaries(ResultsTest):
    """Inputs just inside and just outside the 24-bit range after every shift, on both paths."""

    sequence = SaturationBoundariesSequence