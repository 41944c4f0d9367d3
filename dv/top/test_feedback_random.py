"""Random branch programs at the ports of etq_top, checked against the model."""

import os
import pyuvm


from base_test import TopSequence, TopTest
from model import regmap as rm
from model.script import Script
from test_feedback_lib import (BUILD, ENTRIES, WAVES, ArmPlan, Bench, Entry, close_words_of, measure, report,
                               run_bench)

RUN_WORDS = 2400
LEAST_MEASURED = 10


def absent_bits(rng):
    """Mask bits of tones that the build lacks, which the block ignores."""
    if BUILD.n_tones == 16 or rng.random() > 0.3:
        return 0
    return 1 << int(rng.integers(BUILD.n_tones, 16))


def random_table_entry(bench, index):
    rng = bench.rng
    entry = bench.random_entry(index, secondary=0.4)
    mask, value = entry.mask, entry.value
    if rng.random() < 0.15:
        # A literal on an absent tone's bit, which reads zero
        bit = absent_bits(rng).bit_length() - 1
        if bit >= 0:
            mask |= 1 << bit
            value |= int(rng.integers(2)) << bit
    return Entry(mask, value, entry.actions, int(rng.random() < 0.9))


def rewrite(bench, indices):
    """Commit new contents to some entries while no wait can be evaluated."""
    entries = {index: random_table_entry(bench, index) for index in indices}

    async def action(env):
        s = Script(BUILD)
        for index, entry in entries.items():
            s.entry(index, entry.mask, entry.value, dict(entry.actions), entry.enable)
        env.log.info(f"table: rewriting entries {sorted(entries)} from cycle {env.cycle}")
        await env.perform(s)
    return action


def episode(bench, word, busy):
    """Windows on a few tones and waits on a few channels around one word. `busy` holds
    the first word on which each channel's queue takes a wait on time. Returns the word
    of the next episode."""
    rng = bench.rng
    n_tones, n_drive = BUILD.n_tones, BUILD.n_drive
    tones = [int(t) for t in rng.choice(n_tones, size=int(rng.integers(1, min(5, n_tones) + 1)), replace=False)]
    for tone in tones:
        length = int(rng.choice([1, 2, 7, 8, 9, int(rng.integers(10, 300)), int(rng.integers(300, 1200))]))
        bench.place(tone, length, 8 * (word + int(rng.integers(0, 10))), gap=int(rng.integers(0, 24)))
    free = [c for c in range(n_drive) if busy[c] <= word]
    channels = [int(c) for c in rng.permutation(free)[:int(rng.integers(1, min(4, n_drive) + 1))]]
    if rng.random() < 0.15:
        # A wait that its queue reaches late
        channels.append(int(rng.integers(n_drive)))
    for channel in dict.fromkeys(channels):
        on_time = channel in free
        draw = rng.random()
        if draw < 0.06 and on_time:
            awaited = ()
        else:
            awaited = tuple(sorted(int(t) for t in rng.choice(tones, size=int(rng.integers(1, len(tones) + 1)),
                                                              replace=False)))
            if draw > 0.9:
                awaited = tuple(sorted(set(awaited) | {int(rng.integers(n_tones))}))
        first = int(rng.integers(ENTRIES))
        last = int(rng.integers(first, ENTRIES)) if rng.random() < 0.9 else int(rng.integers(0, first + 1))
        arm = ArmPlan(channel, 8 * (word + int(rng.integers(-2, 3))) + int(rng.integers(8)), awaited,
                      first=first, last=last, skip=int(rng.choice([0, 0, 1, 2])), extra_mask=absent_bits(rng))
        satisfied = bench.satisfied_word(arm)
        if satisfied is None:
            needed = 1 << 16
            arm.timeout = int(rng.choice([0, 2, 8, 60]))
        else:
            needed = satisfied - (arm.sample >> 3)
            arm.timeout = max(0, int(rng.choice([0, 2, 8, needed, needed + 2, needed + 60],
                                                p=[0.1, 0.1, 0.1, 0.15, 0.2, 0.35])))
        bench.arms.append(arm)
        bench.drive[channel].append(arm)

        # Continuation near the resume distance, some of it late
        outcome = (arm.sample >> 3) + min(needed, arm.timeout) + rm.HANDOFF
        count = int(rng.integers(0, 4))
        for _ in range(count):
            sample = 8 * (outcome + 16 + int(rng.integers(-2, 30))) + int(rng.integers(8))
            if rng.random() < 0.8:
                bench.drive[channel].append(rm.play(sample, int(rng.integers(WAVES))))
            else:
                bench.drive[channel].append(rm.set_phase(sample, ((2 * int(rng.integers(8)) + 1) << 28)))
        busy[channel] = max(busy[channel], outcome + 16 + 32 + count)

    # Now and then a PLAY that may meet a feedback start
    latest = max(bench.tone_windows[t][-1].close_word for t in tones)
    if rng.random() < 0.3:
        channel = int(rng.integers(n_drive))
        bench.drive[channel].append(rm.play(8 * (latest + 32 + int(rng.integers(-1, 2))) + int(rng.integers(8)),
                                            int(rng.integers(WAVES))))
    return word + int(rng.integers(6, 40))


def plan_random(seed):
    bench = Bench(BUILD, seed)
    rng = bench.rng
    for index in range(ENTRIES):
        bench.table[index] = random_table_entry(bench, index)
    word = 30
    rewrites = 0
    busy = {channel: 0 for channel in range(BUILD.n_drive)}
    while word < RUN_WORDS:
        if word > 300 and rng.random() < 0.04:
            # Let every window close and every wait resolve, commit new entries, then go on
            # well past the commit
            quiet = max(max(bench.line_free.values()) // 8, max(busy.values())) + 2
            indices = [int(i) for i in rng.choice(ENTRIES, size=int(rng.integers(2, 8)), replace=False)]
            bench.at(quiet, rewrite(bench, indices))
            rewrites += 1
            word = quiet + 60
            for line in bench.line_free:
                bench.line_free[line] = max(bench.line_free[line], 8 * word)
            continue
        word = episode(bench, word, busy)
    return bench, rewrites


class RandomBranchesSequence(TopSequence):
    async def body(self):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        bench, rewrites = plan_random(seed)
        env, prediction = await run_bench(self, bench, "random_branches", end_word=RUN_WORDS + 200)
        figures, skipped = measure(env, prediction, close_words_of(bench, prediction), strict=False)
        failures = report(env, figures, "random_branches")
        arms = prediction.arms
        late = sum(q.late for q in prediction.queues.values())
        env.log.info(f"seed {seed}: {len(bench.windows)} windows, {len(arms)} arms"
                     f" ({sum(a.taken for a in arms)} taken, {sum(a.timed_out for a in arms)} timed out,"
                     f" {sum(a.cancelled for a in arms)} cancelled), {rewrites} table rewrites,"
                     f" {len(prediction.dropped_starts)} dropped starts, {late} late instructions")
        env.log.info(f"{len(skipped)} conditional pulses not measured, because their channel was busy"
                     " or the start was dropped")
        mismatched = []
        for arm in arms:
            if arm.satisfied_word is not None and not arm.cancelled:
                planned = close_words_of(bench, prediction)[id(arm)]
                if planned != arm.satisfied_word:
                    mismatched.append(f"{arm.describe()}: the window program gives word {planned}")
        for line in mismatched:
            env.log.error(line)
        assert not mismatched, f"{len(mismatched)} arms satisfied on another word than the window program gives"
        starts = sum(len(a.starts) for a in arms if a.taken and not a.cancelled)
        assert len(figures) >= max(LEAST_MEASURED, starts // 2), \
            f"only {len(figures)} of {starts} conditional pulses measured"
        assert not failures, f"{len(failures)} conditional pulses off W + 32"


@pyuvm.test()
class random_branches(TopTest):
    """Random windows, waits, tables, skips, continuations and PLAYs on every tone and
    channel, with every port checked against the model."""

    sequence = RandomBranchesSequence
