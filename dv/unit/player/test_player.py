"""Pulse player tests."""

import itertools
import random

import numpy as np
import pyuvm

from model import dsp
from player_bench import unpack_samples
from player_env import PlayerSequence, PlayerTest, random_envelope
from player_ref import ENV_SAMPLES, ENV_WAIT, LEAD, PLAYER_LEAD, Plan, Wave, wave_table

SFDR_TARGET_DBC = 84.0
SFDR_SAMPLES = 8192
FIRST_WORD = 20


def random_waves(rng, lengths=(20, 60), starts=(0, 255)):
    return wave_table(
        {w: Wave(rng.randint(*starts), rng.randint(*lengths)) for w in range(16)}
    )


def carrier(run, rng, word=16):
    """A random frequency and phase from the first command word on."""
    run.freq(word, rng.randrange(8), rng.getrandbits(32))
    run.phase(word, rng.randrange(8), rng.getrandbits(32))


def first_samples(board, reference, run):
    """Starts whose first sample came out non-zero exactly on its sample."""
    exact = 0
    for start_run, start, _, length in reference.played_starts:
        if start_run is not run or length == 0:
            continue
        got = unpack_samples(board.dac[run.cycle(start.word)])
        if got[start.offset] != 0:
            exact += 1
    return exact


class OffsetsSequence(PlayerSequence):
    async def body(self):
        plan = Plan("offsets", seed=301)
        rng = random.Random(401)
        envelope = random_envelope(rng)
        plan.idle(4)
        # Space the pulses so that each starts after a silent stretch of 12 words or more
        spacing = 24
        run = plan.run(FIRST_WORD + 2 * 8 * spacing + 30)
        plan.set_waves(0, random_waves(rng))
        carrier(run, rng)
        word = FIRST_WORD
        for kind in ("play", "feedback"):
            for offset in range(8):
                wave = rng.randrange(16)
                if kind == "play":
                    run.play(word, offset, wave)
                else:
                    run.feedback(word, wave, offset)
                word += spacing
        board, reference = await self.run_plan(plan, envelope)
        print(f"offsets: {first_samples(board, reference, run)} of 16 pulses began on their exact sample")

        # Measure the feedback start to first DAC sample distance at the port
        distances = []
        for arrival, (offset, _) in sorted(plan.feedback.items()):
            for cycle in range(arrival, arrival + 40):
                got = unpack_samples(board.dac[cycle])
                if got.any():
                    distances.append((cycle - arrival, int(np.argmax(got != 0)), offset))
                    break
        expected = [(PLAYER_LEAD, offset, offset) for offset in range(8)]
        assert distances == expected, f"offsets: (cycles, first lane, offset) seen {distances}"
        print(
            f"offsets: feedback start to its first DAC sample took {PLAYER_LEAD} cycles at every offset, "
            f"so a close in word W gives its conditional pulse on word W + 20 + {PLAYER_LEAD}"
        )


@pyuvm.test()
class test_offsets(PlayerTest):
    """PLAY and feedback starts at every offset land on their own sample."""

    sequence = OffsetsSequence


class LengthsSequence(PlayerSequence):
    async def body(self):
        plan = Plan("lengths", seed=302)
        rng = random.Random(402)
        envelope = random_envelope(rng)
        plan.idle(4)
        short = [1, 7, 8, 9]
        table = {index: Wave(rng.randrange(256), length) for index, length in enumerate(short)}
        table[4] = Wave(255, 4096)
        table[5] = Wave(17, 4096)
        table[6] = Wave(255, 40)
        plan.set_waves(0, wave_table(table))
        cases = [(wave, offset) for wave in range(4) for offset in range(8)]
        cases += [(6, 3), (6, 7), (4, 0), (5, 5), (4, 7)]
        words = FIRST_WORD + 6 * len(cases) + 3 * (ENV_SAMPLES // 8) + 40
        run = plan.run(words)
        carrier(run, rng)
        word = FIRST_WORD
        for index, (wave, offset) in enumerate(cases):
            if index % 3 == 2:
                run.feedback(word, wave, offset)
            else:
                run.play(word, offset, wave)
            length = table[wave].length
            word += (offset + length) // 8 + 3
        await self.run_plan(plan, envelope)
        print("lengths: lengths 1, 7, 8, 9 at every offset, 40 and 4,096 across the envelope's end")


@pyuvm.test()
class test_lengths(PlayerTest):
    """Lengths 1, 7, 8, 9 and 4,096, with envelope wrap-around."""

    sequence = LengthsSequence


class BackToBackSequence(PlayerSequence):
    async def body(self):
        plan = Plan("back_to_back", seed=303)
        plan.junk = True
        rng = random.Random(403)
        envelope = random_envelope(rng)
        plan.idle(4)
        count = 240
        run = plan.run(FIRST_WORD + count + 40)
        plan.set_waves(0, random_waves(rng, lengths=(1, 24)))
        carrier(run, rng)
        for index in range(count):
            word = FIRST_WORD + index
            if rng.random() < 0.3:
                run.feedback(word, rng.randrange(16), rng.randrange(8))
            else:
                run.play(word, rng.randrange(8), rng.randrange(16))
        board, reference = await self.run_plan(plan, envelope)
        cut = sum(1 for _, start, wave, length in reference.played_starts if length < wave.length)
        print(f"back_to_back: {count} starts on consecutive words, {cut} cut short by the next start")


@pyuvm.test()
class test_back_to_back(PlayerTest):
    """Starts on consecutive words at different offsets, ending or cutting each other."""

    sequence = BackToBackSequence


class RestartInsideSequence(PlayerSequence):
    async def body(self):
        plan = Plan("restart", seed=304)
        rng = random.Random(404)
        envelope = random_envelope(rng)
        plan.idle(4)
        count = 60
        run = plan.run(FIRST_WORD + 10 * count + 60)
        # Waves 0 to 11 are long, 12 to 15 shorter than what is left of a long pulse
        table = {w: Wave(rng.randrange(256), rng.randint(200, 400)) for w in range(12)}
        table.update({w: Wave(rng.randrange(256), rng.randint(5, 20)) for w in range(12, 16)})
        plan.set_waves(0, wave_table(table))
        carrier(run, rng)
        word = FIRST_WORD
        for index in range(count):
            wave = 12 + rng.randrange(4) if index % 3 == 2 else rng.randrange(12)
            if index % 4 == 3:
                run.feedback(word, wave, rng.randrange(8))
            else:
                run.play(word, rng.randrange(8), wave)
            # Leave the old pulse time to show through after a short one
            word += 12 if wave >= 12 else rng.randint(1, 9)
        board, reference = await self.run_plan(plan, envelope)
        cut = sum(1 for _, start, wave, length in reference.played_starts if length < wave.length)
        print(f"restart: {count} starts, {cut} of them ended by the next start, short pulses inside long ones")


@pyuvm.test()
class test_restart_inside(PlayerTest):
    """A new start inside a running pulse ends it on the new start's sample."""

    sequence = RestartInsideSequence


class FeedbackPhaseSequence(PlayerSequence):
    async def body(self):
        plan = Plan("feedback_phase", seed=305)
        rng = random.Random(405)
        envelope = random_envelope(rng)
        plan.idle(4)
        cases = list(itertools.product((1, 2, 3, 4), range(8), ("play", "feedback")))
        gap = 12
        run = plan.run(FIRST_WORD + 8 + gap * len(cases) + 40)
        table = {w: Wave(rng.randrange(256), 400) for w in range(8)}
        table.update({w: Wave(rng.randrange(256), 40) for w in range(8, 16)})
        plan.set_waves(0, wave_table(table))
        carrier(run, rng)
        word = FIRST_WORD + 8
        for earlier, offset, kind in cases:
            old_wave = rng.randrange(8)
            if kind == "play":
                run.play(word - earlier, offset, old_wave)
            else:
                run.feedback(word - earlier, old_wave, offset)
            run.feedback(word, 8 + rng.randrange(8))
            word += gap
        # Reads keep the envelope port busy while the pulses play
        for index in range(250):
            plan.read(run.cycle(FIRST_WORD) + 3 * index, rng.randrange(512))
        board, reference = await self.run_plan(plan, envelope)
        print(
            f"feedback_phase: {len(cases)} feedback starts on word T with the running pulse begun "
            "1 to 4 words earlier at offsets 0 to 7, each first sample on sample 0 of T"
        )


@pyuvm.test()
class test_feedback_phase(PlayerTest):
    """Feedback start on a channel whose pulse began 1 to 4 words earlier at every offset."""

    sequence = FeedbackPhaseSequence


class FeedbackAgainstPlaySequence(PlayerSequence):
    async def body(self):
        plan = Plan("feedback_play", seed=306)
        rng = random.Random(406)
        envelope = random_envelope(rng)
        plan.idle(4)
        run = plan.run(200)
        plan.set_waves(0, random_waves(rng, lengths=(30, 60)))
        carrier(run, rng)
        word = FIRST_WORD
        # Same word, PLAY on sample 0 and on sample 5
        for offset in (0, 5, 7):
            run.play(word, offset, 1)
            run.feedback(word, 2)
            word += 12
        # Neighbouring words do not collide
        run.feedback(word, 3)
        run.play(word + 1, 3, 4)
        word += 12
        run.play(word, 6, 5)
        run.feedback(word + 1, 6)
        word += 12
        # Same word while an older pulse runs
        run.play(word, 2, 7)
        run.play(word + 2, 4, 8)
        run.feedback(word + 2, 9)
        board, reference = await self.run_plan(plan, envelope)
        dropped = sum(1 for s in run.starts if s.dropped)
        assert dropped == 4 and len(board.collisions) == 4
        print(
            f"feedback_play: {dropped} PLAYs dropped against feedback starts, "
            f"{len(board.collisions)} collisions"
        )


@pyuvm.test()
class test_feedback_against_play(PlayerTest):
    """Feedback and PLAY on one word: feedback wins and a collision is flagged."""

    sequence = FeedbackAgainstPlaySequence


class FreqPhaseWithPlaySequence(PlayerSequence):
    async def body(self):
        plan = Plan("freq_phase", seed=307)
        rng = random.Random(407)
        envelope = random_envelope(rng)
        plan.idle(4)
        run = plan.run(FIRST_WORD + 16 * 10 + 40)
        plan.set_waves(0, random_waves(rng, lengths=(40, 70)))
        word = FIRST_WORD
        for offset in range(8):
            run.freq(word, offset, rng.getrandbits(32))
            run.phase(word, offset, rng.getrandbits(32))
            run.play(word, offset, rng.randrange(16))
            word += 10
        for offset in range(8):
            run.play(word, offset, rng.randrange(16))
            run.freq(word + 2, (offset + 3) % 8, rng.getrandbits(32))
            run.phase(word + 3, rng.randrange(8), rng.getrandbits(32))
            word += 10
        await self.run_plan(plan, envelope)
        print("freq_phase: retunes on the first sample of PLAYs at offsets 0 to 7 and inside pulses")


@pyuvm.test()
class test_freq_phase_with_play(PlayerTest):
    """SET_FREQ and SET_PHASE on a PLAY's sample and inside a pulse."""

    sequence = FreqPhaseWithPlaySequence


class SpecialFrequenciesSequence(PlayerSequence):
    async def body(self):
        plan = Plan("special_freq", seed=308)
        rng = random.Random(408)
        envelope = random_envelope(rng)
        plan.idle(4)
        settings = [
            (0x8000_0000, 0),
            (0x8000_0000, 0x4000_0000),
            (0x8000_0000, 0x1234_5678),
            (-1, 0),
            (-0x1234_5678, 0x0BAD_CAFE),
            (-0x7FFF_FFFF, 0x8000_0000),
            (0x7FFF_FFFF, 0),
            (0, 0x2000_0000),
        ]
        run = plan.run(FIRST_WORD + 14 * len(settings) + 40)
        plan.set_waves(0, random_waves(rng, lengths=(64, 80)))
        word = FIRST_WORD
        for index, (freq, phase) in enumerate(settings):
            run.freq(word, index % 8, freq)
            run.phase(word, index % 8, phase)
            run.play(word, (index * 3) % 8, rng.randrange(16))
            word += 14
        await self.run_plan(plan, envelope)
        print("special_freq: F = 0x80000000, -1, -0x12345678, -0x7fffffff, 0x7fffffff and 0")


@pyuvm.test()
class test_special_frequencies(PlayerTest):
    """Half the band, negative and extreme frequency words."""

    sequence = SpecialFrequenciesSequence


class FullScaleSequence(PlayerSequence):
    async def body(self):
        plan = Plan("full_scale", seed=309)
        rng = random.Random(409)
        extremes = (-32768, -32767, 32767)
        envelope = [(rng.choice(extremes), rng.choice(extremes)) for _ in range(ENV_SAMPLES)]
        plan.idle(4)
        run = plan.run(FIRST_WORD + 300)
        plan.set_waves(0, random_waves(rng, lengths=(100, 200)))
        carrier(run, rng)
        word = FIRST_WORD
        while word < FIRST_WORD + 260:
            run.play(word, rng.randrange(8), rng.randrange(16))
            word += rng.randint(5, 30)
        board, _ = await self.run_plan(plan, envelope)
        values = np.concatenate([unpack_samples(v) for v in board.dac.values()])
        rails = int(np.sum((values == 32767) | (values == -32768)))
        assert rails > 0, "full_scale: no sample reached the rails"
        print(f"full_scale: {rails} samples on the 16-bit rails")


@pyuvm.test()
class test_full_scale(PlayerTest):
    """Full-scale envelopes saturate to 16 bits."""

    sequence = FullScaleSequence


def access_plan(name, seed, every_word):
    """Pulses from the lower envelope half while the upper half is rewritten and read back."""
    plan = Plan(name, seed=seed)
    rng = random.Random(seed + 100)
    envelope = random_envelope(rng)
    plan.idle(4)
    run = plan.run(900)
    table = {w: Wave(rng.randrange(128), rng.randint(12, 80)) for w in range(8)}
    table.update({w: Wave(128 + rng.randrange(128), rng.randint(12, 80)) for w in range(8, 16)})
    plan.set_waves(0, wave_table(table))
    carrier(run, rng)

    if every_word:
        for word in range(FIRST_WORD, 480):
            if word % 5 == 0:
                run.feedback(word, rng.randrange(8), rng.randrange(8))
            else:
                run.play(word, rng.randrange(8), rng.randrange(8))
    else:
        sample = 8 * FIRST_WORD + 3
        while sample < 8 * 480:
            wave = rng.randrange(8)
            word, offset = divmod(sample, 8)
            if rng.random() < 0.2:
                run.feedback(word, wave, offset)
            else:
                run.play(word, offset, wave)
            sample += table[wave].length
    start = run.cycle(40)
    upper = rng.sample(range(256, 512), 120)
    for index, addr in enumerate(upper):
        data = [(rng.randint(-23000, 23000), rng.randint(-23000, 23000)) for _ in range(8)]
        plan.write(start + 2 * index, addr, data)
        if index % 3 == 0:
            plan.read(start + 2 * index, addr)
        if index % 4 == 1:
            plan.read(start + 2 * index, rng.randrange(256))

    # Pulses from the rewritten half
    for word in range(560, 840):
        if word % 2:
            run.play(word, rng.randrange(8), 8 + rng.randrange(8))
    return plan, envelope


class EnvelopeAccessSequence(PlayerSequence):
    async def body(self):
        plan, envelope = access_plan("envelope_access", 310, every_word=False)
        board, _ = await self.run_plan(plan, envelope)
        assert board.access_waits, "envelope_access: no accesses measured"
        print(
            f"envelope_access: {len(plan.requests)} accesses during back-to-back pulses, longest wait "
            f"{max(board.access_waits)} cycles (withdrawn after {ENV_WAIT}), "
            f"read latency {board.read_latencies} cycles"
        )


@pyuvm.test()
class test_envelope_access(PlayerTest):
    """Envelope writes and reads while pulses play back to back."""

    sequence = EnvelopeAccessSequence


class EnvelopeAccessEveryWordSequence(PlayerSequence):
    async def body(self):
        plan, envelope = access_plan("access_every_word", 315, every_word=True)
        plan.all_placed = False
        board, _ = await self.run_plan(plan, envelope)
        withdrawn = sum(board.withdrawn.values())
        placed = sum(board.placed.values())
        assert withdrawn, "access_every_word: no access was withdrawn, so the stimulus misses its purpose"
        assert placed + withdrawn == len(plan.requests)
        print(
            f"access_every_word: {len(plan.requests)} accesses, {placed} placed after at most "
            f"{max(board.access_waits, default=0)} cycles, {withdrawn} withdrawn after {ENV_WAIT}, "
            f"read latency {board.read_latencies} cycles"
        )


@pyuvm.test()
class test_envelope_access_every_word(PlayerTest):
    """Envelope accesses while a pulse starts on every word: each is placed within ENV_WAIT
    cycles with its effect, or withdrawn then with none."""

    sequence = EnvelopeAccessEveryWordSequence


class EnvelopeRewriteSequence(PlayerSequence):
    async def body(self):
        plan = Plan("envelope_rewrite", seed=316)
        rng = random.Random(416)
        envelope = random_envelope(rng)
        plan.idle(4)
        run = plan.run(600)
        plan.set_waves(0, wave_table({w: Wave(16 * w, 256) for w in range(16)}))
        carrier(run, rng)
        word = FIRST_WORD
        while word < 560:
            wave = rng.randrange(16)
            run.play(word, rng.randrange(8), wave)
            # Rewrite groups of this pulse around the time they are played
            for group in range(0, 32, 3):
                addr = 32 * wave + group
                due = run.cycle(word + group) - rng.randrange(0, 20)
                data = [(rng.randint(-23000, 23000), rng.randint(-23000, 23000)) for _ in range(8)]
                plan.write(due, addr, data)
            word += 33
        board, reference = await self.run_plan(plan, envelope)
        print(f"envelope_rewrite: {len(plan.requests)} groups rewritten during their own pulses")


@pyuvm.test()
class test_envelope_rewrite(PlayerTest):
    """Groups rewritten while a pulse reads them give the old or the new samples."""

    sequence = EnvelopeRewriteSequence


class StopSequence(PlayerSequence):
    async def body(self):
        plan = Plan("stop", seed=311)
        rng = random.Random(411)
        envelope = random_envelope(rng)
        plan.idle(4)
        stop = 200
        first = plan.run(stop + 1)
        plan.set_waves(0, wave_table({0: Wave(3, 4096), 1: Wave(9, 50), 2: Wave(100, 30)}))
        first.freq(16, 2, 0x1357_9BDF)
        first.phase(16, 2, 0x2468_ACE0)
        first.play(150, 3, 0)
        first.freq(stop + 2, 4, 0x7777_0001)
        first.phase(stop + 1, 0, 0x4000_0000)
        first.play(stop + 3, 0, 1)
        first.feedback(stop + 5, 2)
        plan.idle(10)
        second = plan.run(120)
        second.play(40, 5, 1)
        second.feedback(60, 2)
        board, _ = await self.run_plan(plan, envelope)
        print("stop: zeros from the word after the stop word, later commands discarded, next run clean")


@pyuvm.test()
class test_stop(PlayerTest):
    """STOP ends the pulse at the stop word and discards later commands."""

    sequence = StopSequence


class DacStallSequence(PlayerSequence):
    async def body(self):
        plan = Plan("dac_stall", seed=312)
        rng = random.Random(412)
        envelope = random_envelope(rng)
        plan.idle(20)
        run = plan.run(300)
        plan.idle(20)
        plan.set_waves(0, random_waves(rng))
        carrier(run, rng)
        for word in range(FIRST_WORD, 280, 7):
            run.play(word, rng.randrange(8), rng.randrange(16))
        plan.tready_low = {c for c in range(len(plan.cycles)) if rng.random() < 0.25}
        plan.tready_low.add(run.cycle(run.stop_word))
        plan.tready_low.add(run.cycle(run.stop_word + 1))
        await self.run_plan(plan, envelope)


@pyuvm.test()
class test_dac_stall(PlayerTest):
    """DAC stalls are counted in running cycles only and never change the samples."""

    sequence = DacStallSequence


class PrerollSequence(PlayerSequence):
    async def body(self):
        plan = Plan("preroll", seed=318)
        rng = random.Random(418)
        envelope = random_envelope(rng)
        plan.idle(6)
        first = plan.run(120, preroll=LEAD)
        plan.set_waves(0, random_waves(rng))
        first.freq(0, 0, rng.getrandbits(32))
        first.phase(0, 0, rng.getrandbits(32))
        first.play(0, 0, rng.randrange(16))
        first.feedback(1, rng.randrange(16), 5)
        first.play(30, 2, rng.randrange(16))
        plan.idle(8)
        second = plan.run(80, preroll=LEAD)
        second.play(3, 7, rng.randrange(16))
        # Hold tready low over both pre-rolls and the words around them
        for run in (first, second):
            plan.tready_low |= set(range(run.cycle(-LEAD) - 2, run.cycle(4)))
        board, reference = await self.run_plan(plan, envelope)
        exact = first_samples(board, reference, first) + first_samples(board, reference, second)
        assert exact == 4, f"preroll: {exact} of 4 pulses began on their exact sample"
        print(f"preroll: pulses on words 0, 1 and 3 from commands in the pre-roll, {len(board.stalls)} stalls"
              f" counted for {len(plan.tready_low)} cycles of tready low")


@pyuvm.test()
class test_preroll(PlayerTest):
    """Pulses on words 0 and 1 from commands delivered in the pre-roll, zero DAC words and no
    stall counted in the pre-roll."""

    sequence = PrerollSequence


class WaveTableTimingSequence(PlayerSequence):
    async def body(self):
        plan = Plan("wave_timing", seed=313)
        rng = random.Random(413)
        envelope = random_envelope(rng)
        plan.idle(4)
        deltas = (-16, -14, -13, -12, -11, -10, -8, -4)
        gap = 40
        run = plan.run(FIRST_WORD + 30 + gap * len(deltas) * 2 + 20)
        carrier(run, rng)
        old = wave_table({3: Wave(10, 24)})
        new = wave_table({3: Wave(200, 40)})
        plan.set_waves(0, old)
        word = FIRST_WORD + 30
        cases = []
        for kind in ("play", "feedback"):
            for delta in deltas:
                if kind == "play":
                    start = run.play(word, 2, 3)
                else:
                    start = run.feedback(word, 3, 2)
                run.waves(word + delta, new)
                run.waves(word + 20, old)
                cases.append((start, delta))
                word += gap
        board, reference = await self.run_plan(plan, envelope)
        used = {id(start): wave for _, start, wave, _ in reference.played_starts}
        for start, delta in cases:
            want = new[3] if delta <= -PLAYER_LEAD else old[3]
            assert used[id(start)] == want, f"wave_timing: test intent for {start.kind} at delta {delta}"
        print(
            f"wave_timing: entries changed {list(deltas)} cycles from the first word, "
            f"the new one used from {-PLAYER_LEAD} and earlier, for PLAY and feedback starts"
        )


@pyuvm.test()
class test_wave_table_timing(PlayerTest):
    """A start uses its waveform entry as it stood 12 cycles before its first sample."""

    sequence = WaveTableTimingSequence


class SfdrSequence(PlayerSequence):
    async def body(self):
        plan = Plan("sfdr", seed=314)
        envelope = [(32767, 0)] * ENV_SAMPLES
        frequencies = [0x0123_4567, 0x1234_5679, -0x2AAA_AAAB, 0x3333_3333, 0x6789_ABCD]
        words = SFDR_SAMPLES // 8
        span = words + 24
        plan.idle(4)
        run = plan.run(FIRST_WORD + span * len(frequencies) + 20)
        plan.set_waves(0, wave_table({0: Wave(0, ENV_SAMPLES)}))
        starts = []
        for index, freq in enumerate(frequencies):
            word = FIRST_WORD + span * index
            run.freq(word, 0, freq)
            run.phase(word, 0, 0x1000_0000 * index)
            run.play(word, 0, 0)
            run.feedback(word + words // 2, 0)
            starts.append(word)
        board, _ = await self.run_plan(plan, envelope)
        figures = []
        for freq, word in zip(frequencies, starts):
            samples = np.concatenate([unpack_samples(board.dac[run.cycle(w)]) for w in range(word, word + words)])
            assert samples.size == SFDR_SAMPLES
            figure = dsp.sfdr_dbc(samples.astype(np.float64))
            figures.append(figure)
            rate = freq / 2**32
            print(f"sfdr: F {freq & 0xFFFFFFFF:#010x} ({rate:+.6f} of the rate) {figure:.1f} dBc")
        print(f"sfdr: lowest {min(figures):.1f} dBc, target {SFDR_TARGET_DBC} dBc")
        assert min(figures) >= SFDR_TARGET_DBC, f"sfdr: below {SFDR_TARGET_DBC} dBc"


@pyuvm.test()
class test_sfdr(PlayerTest):
    """SFDR of a constant full-scale envelope over 8,192 samples at five carriers."""

    sequence = SfdrSequence


class RandomSequence(PlayerSequence):
    async def body(self):
        plan = Plan("random", seed=317)
        plan.junk = True
        rng = random.Random(417)
        envelope = random_envelope(rng, limit=32767)
        plan.idle(4)
        table = random_waves(rng, lengths=(1, 300))
        plan.set_waves(0, table)
        starts = 0
        for _ in range(3):
            words = rng.randint(300, 500)
            run = plan.run(words)
            for word in range(16, words + 12):
                if word - 15 < words - 1 and rng.random() < 0.3:
                    run.play(word, rng.randrange(8), rng.randrange(16))
                    starts += 1
                # Keep feedback starts to the run's own words, where a collision is specified
                if word < words and rng.random() < 0.12:
                    run.feedback(word, rng.randrange(16), rng.randrange(8) if rng.random() < 0.3 else 0)
                    starts += 1
                if word - 15 < words - 1 and rng.random() < 0.05:
                    run.freq(word, rng.randrange(8), rng.getrandbits(32))
                if word - 15 < words - 1 and rng.random() < 0.05:
                    run.phase(word, rng.randrange(8), rng.getrandbits(32))
            for word in sorted(rng.sample(range(words), 6)):
                table = list(table)
                table[rng.randrange(16)] = Wave(rng.randrange(256), rng.randint(1, 4096))
                plan.set_waves(run.cycle(word), table)
                table = tuple(table)
            for _ in range(40):
                data = [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(8)]
                plan.write(run.cycle(rng.randrange(words)), rng.randrange(512), data)
            for _ in range(20):
                plan.read(run.cycle(rng.randrange(words)), rng.randrange(512))
            plan.idle(rng.randint(1, 20))
        plan.tready_low = {c for c in range(len(plan.cycles)) if rng.random() < 0.1}
        # Envelope accesses may be withdrawn during a stretch of starts on every word
        plan.all_placed = False
        board, reference = await self.run_plan(plan, envelope)
        print(f"random: {starts} starts over {len(plan.runs)} runs, {len(reference.collisions)} collisions")


@pyuvm.test()
class test_random(PlayerTest):
    """Random starts, retunes, table changes, envelope writes, stalls and stops."""

    sequence = RandomSequence
