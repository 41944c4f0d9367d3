"""Branch table commits around a decision at the ports of etq_top."""

from dataclasses import dataclass, field

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import regmap as rm
from model.block import BlockModel
from model.dsp import PLAYER_TOLERANCE
from model.registers import Registers
from model.script import Script
from test_feedback_lib import BUILD, ArmPlan, Bench, DesignError, Entry

N = BUILD.n_drive
FIRST_WORD = 80
SPACING = 100
ARM_LEAD = 24
SHADOW_LEAD = 50
TIMEOUT_MARGIN = 10
FIRST_ENTRY = 1
KINDS = ("wave", "channel", "taken_to_not", "not_to_taken")
# Kinds whose commit changes both the match and the action of an entry
BOTH_KINDS = ("taken_to_not_wave", "not_to_taken_wave", "taken_to_not_channel", "not_to_taken_channel")
# Words of each feedback pulse that tell the old entry from the new
PULSE_WORDS = 4


@dataclass
class Decision:
    index: int
    offset: int
    kind: str
    entry: int
    tone: int
    close_word: int
    arm: ArmPlan
    old: Entry
    new: Entry
    commit_cycle: int | None = None
    accept_cycle: int | None = None
    allowed: set = field(default_factory=set)
    seen: str | None = None

    @property
    def channels(self):
        return sorted(self.old.channels | self.new.channels)

    def describe(self):
        return (f"decision {self.index} ({self.kind}, entry {self.entry}, arm ch {self.arm.channel},"
                f" close word {self.close_word}): commit at ADC acceptance {self.offset:+d}")


def entry_pair(kind, tone, state, channel, rng):
    """Old and new versions of an entry on one tone's state that act differently."""
    bit = 1 << tone
    match = state << tone
    miss = (1 - state) << tone
    wave = int(rng.integers(4))
    if kind == "wave":
        other = (wave + 1 + int(rng.integers(3))) % 4
        return Entry(bit, match, ((channel, wave),)), Entry(bit, match, ((channel, other),))
    if kind == "channel":
        other = (channel + 1 + int(rng.integers(N - 1))) % N
        return Entry(bit, match, ((channel, wave),)), Entry(bit, match, ((other, wave),))
    if kind == "taken_to_not":
        return Entry(bit, match, ((channel, wave),)), Entry(bit, miss, ((channel, wave),))
    if kind == "not_to_taken":
        return Entry(bit, miss, ((channel, wave),)), Entry(bit, match, ((channel, wave),))
    if kind in ("taken_to_not_wave", "not_to_taken_wave"):
        other = ((channel, (wave + 1 + int(rng.integers(3))) % 4),)
    elif kind in ("taken_to_not_channel", "not_to_taken_channel"):
        other = (((channel + 1 + int(rng.integers(N - 1))) % N, wave),)
    else:
        raise ValueError(kind)
    if kind.startswith("taken_to_not"):
        return Entry(bit, match, ((channel, wave),)), Entry(bit, miss, other)
    return Entry(bit, miss, ((channel, wave),)), Entry(bit, match, other)


def shadow_writes(entry):
    s = Script(BUILD)
    s.entry(0, entry.mask, entry.value, dict(entry.actions), entry.enable)
    writes = [(addr, data) for kind, addr, data in s.ops if kind == "write"]
    # Leave out the commit, which is timed on its own
    return writes[:-1]


def plan(seed, offsets, kinds=KINDS):
    """One decision per offset, each on its own entry, tone rotation and arm channel."""
    bench = Bench(BUILD, seed, table=False)
    rng = bench.rng
    order = [int(k) for k in rng.permutation(list(offsets))]
    decisions = []
    for index, offset in enumerate(order):
        close_word = FIRST_WORD + SPACING * index
        tone = index % BUILD.n_tones
        channel = index % N
        entry = FIRST_ENTRY + index
        kind = kinds[index % len(kinds)]
        state = int(rng.integers(2))
        length = int(rng.integers(8, 41))
        close = 8 * close_word + int(rng.integers(8))
        bench.window(tone, close - length + 1, length, state=state)
        old, new = entry_pair(kind, tone, state, channel, rng)
        bench.table[entry] = old
        arm = ArmPlan(channel, 8 * (close_word - ARM_LEAD) + int(rng.integers(8)), (tone,), first=entry, last=entry)
        bench.arm(arm, timeout_margin=TIMEOUT_MARGIN)
        if arm.word != close_word:
            raise DesignError(f"arm ch {channel} is satisfied at word {arm.word}, not {close_word}")
        decisions.append(Decision(index, offset, kind, entry, tone, close_word, arm, old, new))
    return bench, decisions


def commit_action(decision):
    async def action(env):
        run = env.timebase.runs[0]
        accept = run.cycle_of_word(decision.close_word)
        target = accept + decision.offset
        await env.write_burst(shadow_writes(decision.new))
        await env.to_edge(target - 1)
        (accepted,) = await env.write_burst([(rm.REG_TBL_COMMIT, decision.entry)])
        if accepted != target:
            raise DesignError(f"{decision.describe()}: TBL_COMMIT accepted in cycle {accepted}, wanted {target}")
        decision.commit_cycle = accepted
        decision.accept_cycle = accept
    return action


def moved(writes, decisions, where):
    """The port's writes with each decision's commit given to the model in another cycle,
    or left out where `where` gives None."""
    cycles = {(d.commit_cycle, d.entry): where(d) for d in decisions}
    result = []
    for cycle, addr, data in writes:
        key = (cycle, data & 0x3F)
        if addr == rm.REG_TBL_COMMIT and key in cycles:
            if cycles[key] is None:
                continue
            cycle = cycles[key]
        result.append((cycle, addr, data))
    return result


def dac_agrees(env, prediction, channels, cycles):
    """The DAC words of the channels in the cycles agree with a prediction."""
    for cycle in cycles:
        for channel in channels:
            got = env.dac_word(cycle, channel)
            if got is None:
                return False
            want = prediction.dac_word(channel, cycle)
            for value, target in zip(got, want):
                if np.isnan(target):
                    if value != 0:
                        return False
                elif abs(value - np.clip(target, -32768, 32767)) > PLAYER_TOLERANCE:
                    return False
    return True


def resolve(env, decisions, horizon):
    """Ask the model which entries each decision may see, and find the one on the DAC.

    Returns the problems found."""
    log = env.log
    problems = []
    writes = list(env.writes)
    run = env.timebase.runs[0]

    # Find each arm's satisfied word with the timed commits left out
    bare = BlockModel(BUILD, moved(writes, decisions, lambda d: None), env.adc, horizon).predict()
    by_key = {(a.channel, a.word, a.offset): a for a in bare.arms if a.word is not None}
    for d in decisions:
        arm = by_key.get((d.arm.channel, d.arm.sample >> 3, d.arm.sample & 7))
        if arm is None or arm.satisfied_word != d.close_word:
            raise DesignError(f"{d.describe()}: the model satisfies the arm at"
                              f" {None if arm is None else arm.satisfied_word}")

    # List the entries that the model allows for each evaluation
    regs = Registers(BUILD)
    for write in writes:
        regs.write(*write)
    for d in decisions:
        timeline = regs.table[d.entry]
        cycle = run.cycle_of_word(d.close_word)
        options = timeline.candidates(cycle, cycle + rm.TABLE_COMMIT_WORDS - 1)
        old, new = timeline.at(d.commit_cycle - 1), timeline.at(d.commit_cycle)
        if old == new:
            raise DesignError(f"{d.describe()}: the old and new entries are the same to the model")
        d.allowed = {name for name, value in (("old", old), ("new", new)) if value in options}

    # Predict with every commit seen and with none seen
    seen_all = BlockModel(BUILD, moved(writes, decisions, lambda d: run.cycle_of_word(d.close_word)),
                          env.adc, horizon).predict()
    unseen_all = BlockModel(BUILD, moved(writes, decisions,
                                         lambda d: run.cycle_of_word(d.close_word) + rm.TABLE_COMMIT_WORDS),
                            env.adc, horizon).predict()
    for d in decisions:
        first = run.cycle_of_word(d.close_word + rm.FEEDBACK_LATENCY)
        cycles = range(first - 1, first + PULSE_WORDS)
        if dac_agrees_models(seen_all, unseen_all, d.channels, cycles):
            raise DesignError(f"{d.describe()}: the old and new entries give the same DAC words")
        shows = [name for name, prediction in (("old", unseen_all), ("new", seen_all))
                 if dac_agrees(env, prediction, d.channels, cycles)]
        d.seen = shows[0] if len(shows) == 1 else None
        log.info(f"{d.describe()} (cycle {d.commit_cycle}, ADC word in cycle {d.accept_cycle}):"
                 f" model allows {'/'.join(sorted(d.allowed))}, DAC shows {d.seen or 'neither'}")
        if d.seen is None:
            problems.append(f"{d.describe()}: the DAC shows neither the old nor the new entry's action")
        elif d.seen not in d.allowed:
            problems.append(f"{d.describe()}: the DAC shows the {d.seen} entry, the model allows"
                            f" only the {'/'.join(sorted(d.allowed))} one")

    # Give the model each commit that it leaves open at the edge of the span whose entry
    # the DAC shows, so that verify() checks every port on one prediction of the model
    for d in decisions:
        if len(d.allowed) < 2:
            continue
        cycle = run.cycle_of_word(d.close_word)
        if d.seen != "new":
            cycle += rm.TABLE_COMMIT_WORDS
        for position, (when, addr, data) in enumerate(env.writes):
            if addr == rm.REG_TBL_COMMIT and when == d.commit_cycle and data & 0x3F == d.entry:
                env.writes[position] = (cycle, addr, data)
    return problems


def dac_agrees_models(first, second, channels, cycles):
    """Two predictions give the same DAC words on the channels in the cycles."""
    for cycle in cycles:
        for channel in channels:
            a, b = first.dac_word(channel, cycle), second.dac_word(channel, cycle)
            if not np.array_equal(np.isnan(a), np.isnan(b)):
                return False
            both = ~np.isnan(a)
            if np.any(np.abs(a[both] - b[both]) > 2 * PLAYER_TOLERANCE):
                return False
    return True


async def run_sweep(sequence, name, seed, offsets, kinds=KINDS):
    bench, decisions = plan(seed, offsets, kinds)
    for d in decisions:
        bench.at(d.close_word - SHADOW_LEAD, commit_action(d))
    adc = bench.adc()
    env = sequence.bench(adc)
    await env.start()
    end_word = bench.end_word()
    script = bench.script()
    writes = sum(1 for op in script.ops if op[0] == "write")
    budget = 4 * writes + end_word + 60 * len(decisions) + rm.STOP_DRAIN + 2000
    problems = []

    async def steps():
        env.log.info(f"{name}: {writes} setup writes, {len(decisions)} decisions, commit offsets"
                     f" {min(offsets)} to {max(offsets)} cycles from the close word's ADC acceptance")
        await env.perform(script)
        await env.write(rm.REG_CTRL, rm.CTRL_START)
        for word, _, action in sorted(bench.timed, key=lambda item: item[:2]):
            await env.until_word(word)
            await action(env)
        await env.until_word(end_word)
        env.save(f"{name}_port_writes.json")
        problems.extend(resolve(env, decisions, env.cycle))
        for problem in problems:
            env.log.error(f"{name}: {problem}")
        return await verify(env, name)

    prediction = await env.run(steps(), max_cycles=budget)
    settled = len(problems)

    # Compare the model's arms with what the DAC showed
    by_key = {(a.channel, a.word, a.offset): a for a in prediction.arms if a.word is not None}
    for d in decisions:
        arm = by_key[(d.arm.channel, d.arm.sample >> 3, d.arm.sample & 7)]
        version = d.new if d.seen == "new" else d.old
        want_taken = version.matches(bench.rv_after(d.close_word))
        if arm.taken != want_taken:
            problems.append(f"{d.describe()}: the model's arm is {'taken' if arm.taken else 'not taken'},"
                            f" the {d.seen} entry {'matches' if want_taken else 'does not match'}")

    # Summarize the sweep
    for d in sorted(decisions, key=lambda d: d.offset):
        env.log.info(f"{name}: offset {d.offset:+3d} ({d.kind}): allowed {'/'.join(sorted(d.allowed))},"
                     f" seen {d.seen}")
    counts = {version: sum(1 for d in decisions if d.seen == version) for version in ("old", "new")}
    spans = {tuple(sorted(d.allowed)) for d in decisions}
    old_offsets = [d.offset for d in decisions if d.seen == "old"]
    new_offsets = [d.offset for d in decisions if d.seen == "new"]
    env.log.info(f"{name}: {counts['old']} decisions saw the old entry, at offsets"
                 f" {min(old_offsets, default=None)} to {max(old_offsets, default=None)}, and {counts['new']}"
                 f" the new one, at offsets {min(new_offsets, default=None)} to {max(new_offsets, default=None)}")
    for problem in problems[settled:]:
        env.log.error(f"{name}: {problem}")
    assert not problems, f"{len(problems)} decisions disagree with the model"
    assert spans >= {("old",), ("new",), ("new", "old")}, f"the sweep covers only {sorted(spans)}"
    assert counts["old"] and counts["new"], f"the sweep saw only {counts}"


class CommitSweepSequence(TopSequence):
    async def body(self):
        await run_sweep(self, "commit_sweep", 701, range(-8, rm.TABLE_COMMIT_WORDS + 17))


@pyuvm.test()
class commit_sweep(TopTest):
    """One decision per commit offset from 8 cycles before to 48 cycles after the close
    word's ADC acceptance, each on its own entry whose old and new versions start
    another waveform, another channel, or change taken to not taken or back. Every
    decision must show an entry that the model allows, and both must be seen."""

    sequence = CommitSweepSequence


class MatchAndActionSweepSequence(TopSequence):
    async def body(self):
        await run_sweep(self, "match_and_action_sweep", 703, range(-8, rm.TABLE_COMMIT_WORDS + 17),
                        BOTH_KINDS)


@pyuvm.test()
class match_and_action_sweep(TopTest):
    """The sweep of commit_sweep with commits that change both the match and the action of
    the entry. A taken entry becomes not taken with another waveform or channel, or the
    reverse, so an evaluation that took the match of the matching version and the action
    of the other starts a pulse that neither version starts and fails the decision."""

    sequence = MatchAndActionSweepSequence
