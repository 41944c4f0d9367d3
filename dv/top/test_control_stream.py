"""Result stream at full rate and under backpressure, on every tone."""

import collections
import pyuvm


from base_test import TopSequence, TopTest
from model import regmap as rm
from model.stimulus import AdcStimulus
from test_control_lib import BUILD, H, check_all, push_instr, read_many, rng_for, tone_signal, tones

FIRST_WORD = 20
WINDOWS = 64 if BUILD.n_tones > 8 else 160
LENGTH = 8


def tone_freq(tone):
    return rm.freq_word(0.03 + 0.027 * tone)


def program(rng):
    """Back-to-back windows of eight samples on every tone, each tone at its own offset."""
    writes = []
    for tone in tones():
        thr0 = int(rng.integers(-(1 << 20), 1 << 20))
        values = [10, 1, 0, thr0 & 0xFFFFFFFF, (thr0 >> 32) & 0xFFFF, 0, 0x10]
        names = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI", "COMMIT"]
        writes += [(H.value(f"ETQ_DISC_{n}", tone), v) for n, v in zip(names, values + [1])]
        writes += push_instr(tone, rm.set_freq(8 * 16, tone_freq(tone)))
        first = 8 * FIRST_WORD + tone % 8
        writes += [w for k in range(WINDOWS) for w in push_instr(tone, rm.window(first + LENGTH * k, LENGTH))]
    return writes


def stimulus(rng):
    words = FIRST_WORD + WINDOWS + 200
    signals = {}
    for line in range(BUILD.n_lines):
        freqs = [tone_freq(t) for t in tones() if BUILD.line_of(t) == line]
        signals[line] = tone_signal(rng, words, freqs, amplitude=20000)
    return AdcStimulus(BUILD.n_lines, signals)


def stream_figures(env, prediction):
    """Transfers and filled slots, and the records per tone in window order."""
    slots = collections.Counter(n for _, n in env.transfers)
    total = sum(len(v) for v in prediction.records.values())
    env.log.info(f"stream: {len(env.transfers)} transfers carried {sum(n * c for n, c in slots.items())} records"
                 f" of {total} windows; filled slots per transfer {dict(sorted(slots.items()))}")
    return slots


class EveryToneFullRateSequence(TopSequence):
    async def body(self):
        rng = rng_for(31)
        env = self.bench(stimulus(rng))
        await env.start()

        async def steps():
            writes = program(rng)
            env.log.info(f"loading {len(writes)} writes: {WINDOWS} windows of {LENGTH} samples on each of"
                         f" {BUILD.n_tones} tones")
            await env.write_burst(writes)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(t) for t in tones()])
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(FIRST_WORD + WINDOWS + 40)
            prediction = await check_all(env, "every_tone_full_rate")
            slots = stream_figures(env, prediction)
            assert prediction.counters[rm.COUNT_DROP] == (0, 0)
            assert all(len(prediction.records[t]) == WINDOWS for t in tones())
            assert max(slots) == BUILD.n_tones, "no transfer carried a record of every tone"

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class every_tone_full_rate(TopTest):
    """Every tone closes a window in every word with tready held high: no record is
    dropped, and every tone's records arrive in window order."""

    sequence = EveryToneFullRateSequence


class EveryToneBackpressureSequence(TopSequence):
    async def body(self):
        rng = rng_for(32)
        env = self.bench(stimulus(rng))
        await env.start()
        pattern = {}

        def paused(cycle):
            return pattern.get("run") is not None and pattern["run"](cycle)

        def pauses():
            while True:
                yield paused(env.edge() + 1)

        env.stream.set_pause_generator(pauses())

        async def steps():
            writes = program(rng)
            await env.write_burst(writes)
            (start,) = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            w0 = start + 2
            low_from, low_to = w0 + FIRST_WORD + 30, w0 + FIRST_WORD + 50
            pattern["run"] = lambda cycle: (low_from <= cycle < low_to
                                            or (cycle >= low_to + 20 and (cycle - low_to) % 5 < 3
                                                and cycle < low_to + 60))
            env.log.info(f"tready low in cycles {low_from} to {low_to - 1}, then three of every five"
                         f" cycles up to {low_to + 59}")
            await env.until_word(FIRST_WORD + WINDOWS + 40)
            await read_many(env, [H.ETQ_COUNT(H.ETQ_COUNT_DROP), H.ETQ_ERROR])
            prediction = await check_all(env, "every_tone_backpressure")
            stream_figures(env, prediction)
            drops = [data for _, _, addr, data, _ in env.reads if addr == H.ETQ_COUNT(H.ETQ_COUNT_DROP)][-1]
            total = sum(len(v) for v in prediction.records.values())
            env.log.info(f"DROP {drops} of {total} windows, {total - drops} records received")
            assert 0 < drops < total

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class every_tone_backpressure(TopTest):
    """The same load with tready low for a stretch and then in a pattern: every window
    gives exactly one record or one counted drop, in window order per tone."""

    sequence = EveryToneBackpressureSequence
