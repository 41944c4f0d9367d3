"""Feedback latency sweeps at the ports of etq_top."""

import pyuvm

from base_test import TopSequence, TopTest
from test_feedback_lib import (BUILD, LAST_ENTRY, Bench, check_plan, close_words_of, measure, report,
                               run_bench, summarize_by)

SHORT = (1, 2, 3, 5, 7, 8, 9, 12, 16, 24)
GAP_WORDS = (36, 44)


def next_word(bench, arms):
    """First wait word of the next segment, clear of every pulse of this one."""
    return max(arm.word for arm in arms) + int(bench.rng.integers(*GAP_WORDS))


def short_lengths(bench, tones):
    return {tone: int(bench.rng.choice(SHORT)) for tone in tones}


def tones_with(bench, last, count):
    others = [t for t in range(BUILD.n_tones) if t != last]
    chosen = bench.rng.choice(others, size=count - 1, replace=False) if count > 1 else []
    return [last] + [int(t) for t in chosen]


async def run_sweep(sequence, bench, name, key=None, key_label=None):
    """Run, check the program against the model, measure and report every start."""
    env, prediction = await run_bench(sequence, bench, name)
    problems = check_plan(env, bench, prediction)
    figures, _ = measure(env, prediction, close_words_of(bench, prediction))
    failures = report(env, figures, name)
    if key is not None:
        summarize_by(env, figures, key_label, key)
    planned = sum(len(bench.table[a.entry].actions) for a in bench.arms if a.entry is not None)
    assert len(figures) == planned, f"{len(figures)} conditional pulses measured, {planned} planned"
    assert not problems, f"{len(problems)} waits resolve otherwise than the program plans"
    assert not failures, f"{len(failures)} conditional pulses off W + 32"
    return env, prediction, figures


def plan_of(bench, figure):
    for plan in bench.arms:
        if plan.tags.get("model") is figure.arm:
            return plan
    return None


def plan_tone_count():
    bench = Bench(BUILD, 301)
    rng = bench.rng
    n = BUILD.n_tones
    cases = []
    for count in range(1, n + 1):
        for line in range(BUILD.n_lines):
            last = line * BUILD.tones_per_line + (count * (2 * line + 1)) % BUILD.tones_per_line
            cases.append((count, last))
    if BUILD.n_lines == 1:
        cases += [(int(rng.integers(1, n + 1)), tone) for tone in range(n)]
    word = 30
    index = 0
    for count, last in cases:
        tones = tones_with(bench, last, count)
        channel = index % BUILD.n_drive
        target = (3 * index + 1) % BUILD.n_drive
        arms = bench.segment(word, tones, last, int(rng.integers(8)), short_lengths(bench, tones),
                             [dict(channel=channel, target=target)])
        word = next_word(bench, arms)
        index += 1
    for channel in (0, BUILD.n_drive - 1):
        arms = bench.segment(word, [], None, None, {}, [dict(channel=channel, tones=())])
        word = next_word(bench, arms)
    return bench


class LatencyToneCountSequence(TopSequence):
    async def body(self):
        bench = plan_tone_count()
        env, _, figures = await run_sweep(self, bench, "latency_tone_count",
                                          key=lambda f: len(f.arm.tones), key_label="awaited tones")
        summarize_by(env, figures, "last tone", lambda f: plan_of(bench, f).tags["last_tone"])
        summarize_by(env, figures, "line of the last tone",
                     lambda f: "none" if plan_of(bench, f).tags["last_tone"] is None
                     else BUILD.line_of(plan_of(bench, f).tags["last_tone"]))


@pyuvm.test()
class latency_tone_count(TopTest):
    """One to all awaited tones, the last to close on every tone and on both lines,
    and waits with an empty mask."""

    sequence = LatencyToneCountSequence


def plan_close_offset():
    bench = Bench(BUILD, 302)
    rng = bench.rng
    word = 30
    index = 0
    for offset in range(8):
        for length in (1, 8, int(rng.integers(2, 40))):
            count = int(rng.integers(1, min(4, BUILD.n_tones) + 1))
            last = int(rng.integers(BUILD.n_tones))
            tones = tones_with(bench, last, count)
            lengths = short_lengths(bench, tones)
            lengths[last] = length
            arms = bench.segment(word, tones, last, offset, lengths,
                                 [dict(channel=index % BUILD.n_drive, target=(index + 2) % BUILD.n_drive)])
            arms[0].tags["offset"] = offset
            word = next_word(bench, arms)
            index += 1
    return bench


class LatencyCloseOffsetSequence(TopSequence):
    async def body(self):
        bench = plan_close_offset()
        await run_sweep(self, bench, "latency_close_offset",
                        key=lambda f: plan_of(bench, f).tags["offset"], key_label="close offset")


@pyuvm.test()
class latency_close_offset(TopTest):
    """The last sample of the last window at offsets 0 to 7, for windows of 1, 8 and
    other lengths."""

    sequence = LatencyCloseOffsetSequence


def plan_window_length():
    bench = Bench(BUILD, 303, shift=(16, 24))
    rng = bench.rng
    word = 30
    index = 0
    lengths_swept = [1, 2, 7, 8, 9, 63, 64, 65, 257, 1000]
    for length in lengths_swept + [1000] * (BUILD.n_lines - 1) + [65536]:
        line = index % BUILD.n_lines
        last = line * BUILD.tones_per_line + int(rng.integers(BUILD.tones_per_line))
        tones = tones_with(bench, last, int(rng.integers(1, min(3, BUILD.n_tones) + 1)))
        lengths = short_lengths(bench, tones)
        lengths[last] = length
        arms = bench.segment(word, tones, last, int(rng.integers(8)), lengths,
                             [dict(channel=index % BUILD.n_drive, target=(index + 5) % BUILD.n_drive)])
        arms[0].tags["length"] = length
        word = next_word(bench, arms)
        index += 1
    return bench


class LatencyWindowLengthSequence(TopSequence):
    async def body(self):
        bench = plan_window_length()
        await run_sweep(self, bench, "latency_window_length",
                        key=lambda f: plan_of(bench, f).tags["length"], key_label="last window length")


@pyuvm.test()
class latency_window_length(TopTest):
    """Last windows of 1 to 1,000 samples on every line, and one of 65,536 samples."""

    sequence = LatencyWindowLengthSequence


def plan_matching_entry():
    bench = Bench(BUILD, 304)
    rng = bench.rng
    # Disable a few entries so that a disabled match is passed over
    for index in rng.choice(range(1, LAST_ENTRY), size=6, replace=False):
        entry = bench.table[int(index)]
        bench.set_entry(int(index), entry.mask, entry.value, dict(entry.actions), enable=0)
    word = 30
    index = 0
    kinds = ["entry0", "entry63", "first", "last", "several"] * 4 + ["none", "empty"] * 2
    for kind in kinds:
        count = int(rng.integers(1, min(5, BUILD.n_tones) + 1))
        last = int(rng.integers(BUILD.n_tones))
        tones = set(tones_with(bench, last, count))
        if kind in ("entry0", "entry63"):
            tones |= bench.tones_of(0 if kind == "entry0" else LAST_ENTRY)
        tones = sorted(tones)
        last = tones[int(rng.integers(len(tones)))]
        arms = bench.segment(word, tones, last, int(rng.integers(8)), short_lengths(bench, tones),
                             [dict(channel=index % BUILD.n_drive, kinds=(kind,))])
        word = next_word(bench, arms)
        index += 1
    return bench


class LatencyMatchingEntrySequence(TopSequence):
    async def body(self):
        bench = plan_matching_entry()
        env, _, figures = await run_sweep(self, bench, "latency_matching_entry",
                                          key=lambda f: plan_of(bench, f).tags["kind"], key_label="matching entry")
        for plan in bench.arms:
            model = plan.tags["model"]
            env.log.info(f"{plan.tags['kind']}: {plan.describe()} RV {model.result_vector:#010x}"
                         f" winner {model.entry}, planned {plan.entry}")
        untaken = [p for p in bench.arms if p.tags["kind"] in ("none", "empty")]
        assert all(not p.tags["model"].taken for p in untaken), "an arm without a match was taken"


@pyuvm.test()
class latency_matching_entry(TopTest):
    """Entry 0, entry 63, the first and the last entry of a range and the first match
    among several. Ranges with no match and empty ranges start nothing."""

    sequence = LatencyMatchingEntrySequence


def plan_every_channel():
    bench = Bench(BUILD, 305)
    rng = bench.rng
    word = 30
    for channel in range(BUILD.n_drive):
        for target in (channel, (channel + 1 + int(rng.integers(BUILD.n_drive - 1))) % BUILD.n_drive):
            last = int(rng.integers(BUILD.n_tones))
            tones = set(tones_with(bench, last, int(rng.integers(1, min(4, BUILD.n_tones) + 1))))
            # Await the tones of one entry that starts the target, so that it can win
            tones = sorted(tones | bench.tones_of(int(rng.choice(bench.entries_for(target)))))
            last = tones[int(rng.integers(len(tones)))]
            arms = bench.segment(word, tones, last, int(rng.integers(8)), short_lengths(bench, tones),
                                 [dict(channel=channel, target=target, kinds=("taken",))])
            word = next_word(bench, arms)
    return bench


class LatencyEveryChannelSequence(TopSequence):
    async def body(self):
        bench = plan_every_channel()
        env, _, figures = await run_sweep(self, bench, "latency_every_channel",
                                          key=lambda f: f.channel, key_label="pulse channel")
        summarize_by(env, figures, "waiting channel", lambda f: f.arm.channel)
        assert {f.channel for f in figures} == set(range(BUILD.n_drive)), "a channel had no conditional pulse"
        assert {f.arm.channel for f in figures} == set(range(BUILD.n_drive)), "a queue had no taken wait"


@pyuvm.test()
class latency_every_channel(TopTest):
    """A wait on every drive queue, and a conditional pulse on every channel, both on
    the waiting channel and on another one."""

    sequence = LatencyEveryChannelSequence


def plan_parallel_arms():
    bench = Bench(BUILD, 306)
    rng = bench.rng
    word = 30
    counts = [2, 3, 4, 8, 16] if BUILD.n_drive == 16 else [2, 3, 4]
    for count in counts:
        for mixed in (False, True, False):
            tones = tones_with(bench, int(rng.integers(BUILD.n_tones)),
                               int(rng.integers(2, min(6, BUILD.n_tones) + 1)))
            channels = [int(c) for c in rng.choice(BUILD.n_drive, size=count, replace=False)]
            specs = []
            for channel in channels:
                subset = tones
                if mixed:
                    subset = [int(t) for t in rng.choice(tones, size=int(rng.integers(1, len(tones) + 1)),
                                                         replace=False)]
                specs.append(dict(channel=channel, tones=tuple(sorted(subset)), kinds=("taken", "none")))
            arms = bench.segment(word, tones, tones[0], int(rng.integers(8)), short_lengths(bench, tones),
                                 specs, least_taken=max(2, count // 2))
            for arm in arms:
                arm.tags["parallel"] = count
            word = next_word(bench, arms)
    return bench


class LatencyParallelArmsSequence(TopSequence):
    async def body(self):
        bench = plan_parallel_arms()
        env, _, figures = await run_sweep(self, bench, "latency_parallel_arms",
                                          key=lambda f: plan_of(bench, f).tags["parallel"],
                                          key_label="arms in the segment")
        same_word = {}
        for plan in bench.arms:
            if plan.entry is not None:
                same_word.setdefault(plan.word, []).append(plan)
        widest = max(len(group) for group in same_word.values())
        env.log.info(f"up to {widest} taken arms satisfied on one word")
        assert widest >= 2, "no two taken arms were satisfied on one word"


@pyuvm.test()
class latency_parallel_arms(TopTest):
    """Several arms at once: satisfied by the same results on one word, and by subsets of
    one segment's results on different words."""

    sequence = LatencyParallelArmsSequence
