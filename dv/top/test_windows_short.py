"""Short windows and window bursts at the ports of etq_top."""

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import dsp
from model import regmap as rm
from model.readout import outcome_options
from model.registers import DiscSettings
from model.script import Script
from model.sequencer import first_late, rate_excess
from model.stimulus import AdcStimulus, ToneTrain
from test_readout_common import ToneProgram
from windows_lib import BUILD, clip16, load, noise, read_errors, rng_for

FULL_SCALE = 1 << 30
LAST_TONE = BUILD.n_tones - 1
LAST_CHANNEL = BUILD.n_drive - 1


class Program(ToneProgram):
    """A tone program pushed in the order it was written, with the samples its windows integrate."""

    def __init__(self, tone):
        super().__init__(tone)
        # Samples that the windows integrate, where truncation or STOP cuts them short
        self.integrated = None

    @classmethod
    def from_train(cls, tone, train):
        program = cls(tone)
        program.instructions = list(train.instructions)
        program.windows = list(train.windows)
        program.freq_cmds = list(train.freq_cmds)
        program.phase_cmds = list(train.phase_cmds)
        return program

    def push(self, script):
        super().push(script, ordered=False)

    def words(self):
        return [instr.word for instr in self.instructions]


def integrals(adc, program, windows=None):
    law = program.law()
    line = BUILD.line_of(program.tone)
    out = []
    if windows is None:
        windows = program.windows if program.integrated is None else program.integrated
    for start, length in windows:
        samples = np.arange(start, start + length, dtype=np.int64)
        c, s = law.carrier(samples)
        i_sum, q_sum = dsp.integrate_ideal(adc.effective(line, start, start + length - 1), c, s)
        out.append((i_sum, q_sum, float(dsp.integral_tolerance(length))))
    return out


def settled_settings(rng, values):
    """Discriminator settings under which every integral has one state and one leakage flag.

    Each threshold sits in the widest open stretch between the projections that
    the tolerance box of an integral can reach, widened by the specification's
    band around the ideal projection."""
    largest = max(max(abs(i), abs(q)) + tol for i, q, tol in values)
    shift = int(min(dsp.SHIFT_MAX, max(0, int(largest).bit_length() - 21)))
    for _ in range(200):
        coef_a = int(rng.integers(-(1 << 17), 1 << 17))
        coef_b = int(rng.integers(-(1 << 17), 1 << 17))
        spans = []
        for i_sum, q_sum, tol in values:
            corners = [coef_a * dsp.sat(int(a) >> shift, 24) + coef_b * dsp.sat(int(b) >> shift, 24)
                       for a in (np.ceil(i_sum - tol), np.floor(i_sum + tol))
                       for b in (np.ceil(q_sum - tol), np.floor(q_sum + tol))]
            band = (abs(coef_a) + abs(coef_b)) * (int(tol) >> shift) + 2
            spans.append((min(corners) - band, max(corners) + band))
        spans.sort()
        merged = [list(spans[0])]
        for low, high in spans[1:]:
            if low <= merged[-1][1] + 2:
                merged[-1][1] = max(merged[-1][1], high)
            else:
                merged.append([low, high])
        gaps = sorted(((merged[k][1], merged[k + 1][0]) for k in range(len(merged) - 1)),
                      key=lambda gap: gap[1] - gap[0], reverse=True)
        thresholds = [(low + high) // 2 for low, high in gaps[:2]]
        thresholds += [merged[0][0] - 1000, merged[-1][1] + 1000][:2 - len(thresholds)]
        settings = DiscSettings(shift, coef_a, coef_b, int(thresholds[0]), int(thresholds[-1]))
        if all(len(states) == 1 and len(leaks) == 1
               for states, leaks in (outcome_options(i, q, tol, settings) for i, q, tol in values)):
            return settings
    raise AssertionError("no settings leave every outcome settled")


def program_settings(script, rng, adc, programs):
    chosen = {}
    for program in programs:
        if program.windows:
            settings = settled_settings(rng, integrals(adc, program))
            script.discriminator(program.tone, settings.shift, settings.coef_a, settings.coef_b,
                                 settings.thr0, settings.thr1)
            chosen[program.tone] = settings
    return chosen


def check_records(log, prediction, tone, expected, late_ok=False):
    """The model's windows of a tone against the hand-derived list of (start, close, flags),
    and a received record for each with a settled state."""
    records = [r for r in prediction.records[tone] if r.run == len(prediction.runs) - 1]
    got = [(r.start, r.close, ("T" if r.truncated else "") + ("A" if r.aborted else "")) for r in records]
    assert got == expected, f"tone {tone}: model windows {got} differ from the program's {expected}"
    for number, record in enumerate(records):
        assert record.seq == number % rm.SEQ_MOD
        assert record.observed is not None, f"{record.describe()}: no record received"
        assert record.observed.seq == record.seq
        assert len(record.states) == 1 and len(record.leaks) == 1, f"{record.describe()}: outcome not settled"
        if not late_ok:
            assert not record.issue.late, f"{record.describe()}: late"
    worst = max((r.integral_error(r.observed) for r in records), default=0.0)
    log.info(f"tone {tone}: {len(records)} records in window order, seq {records[0].seq if records else '-'}"
             f" to {records[-1].seq if records else '-'}, worst integral error {worst:.4f} of the bound")
    return records


async def expect_clean(env, prediction):
    """No late or dropped instruction, and ERROR and every counter zero."""
    for queue, model in prediction.queues.items():
        for issue in model.issues:
            assert issue.status == "command" and not issue.late, \
                f"queue {queue}: {issue.instr.describe()} is {issue.status}{' and late' if issue.late else ''}"
    error, counts = await read_errors(env)
    named = {rm.COUNT_NAMES[k]: v for k, v in enumerate(counts) if v}
    env.log.info(f"ERROR {error:#05x}, counters {named or 'all zero'}")
    assert error == 0 and not named, f"ERROR {error:#05x}, counters {named}"


async def start_and_run(env, script, until_word, name):
    env.log.info(f"{name}: loading {sum(op[0] == 'write' for op in script.ops)} writes")
    await load(env, script)
    await env.write(rm.REG_CTRL, rm.CTRL_START)
    env.log.info(f"{name}: started, running to word {until_word}")
    await env.until_word(until_word)
    return await verify(env, name)


def tones_under_test():
    return sorted({0, LAST_TONE})


class FourSampleWindows800804Sequence(TopSequence):
    async def body(self):
        rng = rng_for(1)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 160))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in tones_under_test():
                program = Program(tone)
                program.set_freq(0, int(rng.integers(1 << 32)))
                program.window(800, 4)
                program.window(804, 4)
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            prediction = await start_and_run(env, s, 140, "four_sample_windows_800_804")
            for program in programs:
                check_records(env.log, prediction, program.tone, [(800, 803, ""), (804, 807, "")])
            await expect_clean(env, prediction)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_four_sample_windows_800_804(TopTest):
    """Two 4-sample windows at samples 800 and 804 give two results and no error."""

    sequence = FourSampleWindows800804Sequence


class OneSampleWindowsOnWordZeroSequence(TopSequence):
    async def body(self):
        rng = rng_for(2)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 40))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in tones_under_test():
                program = Program(tone)
                program.set_freq(0, int(rng.integers(1 << 32)))
                for sample in range(8):
                    program.window(sample, 1)
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            prediction = await start_and_run(env, s, 40, "one_sample_windows_on_word_zero")
            for program in programs:
                check_records(env.log, prediction, program.tone, [(k, k, "") for k in range(8)])
            await expect_clean(env, prediction)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_one_sample_windows_on_word_zero(TopTest):
    """Eight one-sample windows on samples 0 to 7, pushed before START."""

    sequence = OneSampleWindowsOnWordZeroSequence


class CarriedWindowThenSevenSequence(TopSequence):
    async def body(self):
        rng = rng_for(3)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 160))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in tones_under_test():
                program = Program(tone)
                program.set_freq(0, int(rng.integers(1 << 32)))
                program.window(8 * 97 + 5, 20)
                for sample in range(801, 808):
                    program.window(sample, 1)
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            prediction = await start_and_run(env, s, 140, "carried_window_then_seven")
            for program in programs:
                check_records(env.log, prediction, program.tone,
                              [(781, 800, "")] + [(k, k, "") for k in range(801, 808)])
            await expect_clean(env, prediction)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_carried_window_then_seven(TopTest):
    """A window carried into word 100 closes on its sample 0, and seven one-sample
    windows fill the rest of the word."""

    sequence = CarriedWindowThenSevenSequence


class EveryLengthAtTheRateBoundSequence(TopSequence):
    async def body(self):
        rng = rng_for(4)
        longest = 1 << 16
        words = 8192 + 3000
        adc = AdcStimulus(BUILD.n_lines, noise(rng, words, 9000))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in range(BUILD.n_tones):
                train = ToneTrain(rng, first_sample=8 + int(rng.integers(8)), longest=2000, long_share=0.08,
                                  gap_share=0.05, retune_share=0.1)
                train.fill(60, burst_share=0.25)
                if tone in (0, LAST_TONE):
                    train.add(longest)
                train.fill(40, burst_share=0.25)
                # Add any short length that the random draw left out
                for length in sorted(set(range(1, 17)) - set(train.lengths())):
                    train.add(length)
                program = Program.from_train(tone, train)
                program.instructions.insert(0, rm.set_freq(0, int(rng.integers(1 << 32))))
                program.freq_cmds.insert(0, (0, program.instructions[0].arg))
                assert first_late(program.words()) is None, f"tone {tone}: the program breaks the rate bound"
                reached = max(rate_excess(program.words())) == rm.RATE_RESERVE
                lengths = sorted({length for _, length in program.windows})
                assert lengths[:16] == list(range(1, 17))
                env.log.info(f"tone {tone}: {len(program.windows)} windows, {len(program.instructions)} instructions,"
                             f" up to {train.starts_per_word()} starts in a word, longest {lengths[-1]},"
                             f" {train.moved} moves to keep the rate bound,"
                             f" bound {'reached' if reached else 'not reached'}")
                assert reached, f"tone {tone}: the program never reaches the rate bound"
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            end = max(start + length for p in programs for start, length in p.windows)
            prediction = await start_and_run(env, s, (end >> 3) + 40, "every_length_at_the_rate_bound")
            for program in programs:
                check_records(env.log, prediction, program.tone,
                              [(start, start + length - 1, "") for start, length in program.windows])
            await expect_clean(env, prediction)

        await env.run(steps(), max_cycles=200000)


@pyuvm.test()
class test_every_length_at_the_rate_bound(TopTest):
    """Windows of every length from 1 to 16 back to back, in bursts that reach the
    rate bound, mixed with long windows up to 65,536 samples, on every tone."""

    sequence = EveryLengthAtTheRateBoundSequence


class TruncationInsideAWordSequence(TopSequence):
    async def body(self):
        rng = rng_for(5)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 160))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in tones_under_test():
                program = Program(tone)
                program.set_freq(0, int(rng.integers(1 << 32)))
                program.window(808, 6)
                program.window(811, 2)
                program.window(813, 1)
                program.window(814, 12)
                program.integrated = [(808, 3), (811, 2), (813, 1), (814, 12)]
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            prediction = await start_and_run(env, s, 140, "truncation_inside_a_word")
            for program in programs:
                check_records(env.log, prediction, program.tone,
                              [(808, 810, "T"), (811, 812, ""), (813, 813, ""), (814, 825, "")])
            error, counts = await read_errors(env)
            env.log.info(f"ERROR {error:#05x}, OVERLAP count {counts[rm.COUNT_OVERLAP]}")
            assert error == 1 << rm.ERR_OVERLAP and counts[rm.COUNT_OVERLAP] == len(programs)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_truncation_inside_a_word(TopTest):
    """A window that starts inside its predecessor in the same word truncates it."""

    sequence = TruncationInsideAWordSequence


class LongestBurstAtTheBoundSequence(TopSequence):
    async def body(self):
        rng = rng_for(6)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 120))
        env = self.bench(adc)
        await env.start()
        middle = 8 * 60 + 7

        async def steps():
            s = Script(BUILD)
            bursts = {0: [list(range(10)), list(range(middle, middle + 11))],
                      LAST_TONE: [list(range(11))]}
            if BUILD.n_tones > 2:
                bursts[1] = [list(range(middle, middle + 11))]
            programs = {}
            for tone, groups in bursts.items():
                program = Program(tone)
                for group in groups:
                    for sample in group:
                        program.window(sample, 1)
                programs[tone] = program
            for tone, program in programs.items():
                late = first_late(program.words())
                env.log.info(f"tone {tone}: {len(program.instructions)} windows, rate bound names"
                             f" {'none' if late is None else program.instructions[late].describe()} as first late")
                assert (late is None) == (tone != LAST_TONE) and (late == 10 or tone != LAST_TONE)
            assert first_late([w >> 3 for w in range(middle, middle + 12)]) == 11
            program_settings(s, rng, adc, list(programs.values()))
            for program in programs.values():
                program.push(s)
            prediction = await start_and_run(env, s, 100, "longest_burst_at_the_bound")

            # The late window moves to W + 16 of its issue cycle at its own offset
            issues = prediction.queues[LAST_TONE].issues
            late = [index for index, issue in enumerate(issues) if issue.late]
            assert late == [10], f"late instructions {late}, expected only the eleventh"
            moved = issues[10]
            run = prediction.runs[0]
            env.log.info(f"eleventh window issued at W = {moved.cycle - run.w0}, takes effect at"
                         f" {moved.word}.{moved.offset}")
            # Issued in the third pre-roll cycle (W = -14), so it lands on word 2 at offset 2
            assert moved.cycle - run.w0 == -14 and moved.sample == 18
            for tone, program in programs.items():
                expected = [(start, start, "") for start, _ in program.windows]
                if tone == LAST_TONE:
                    expected[10] = (moved.sample, moved.sample, "")
                check_records(env.log, prediction, tone, expected, late_ok=tone == LAST_TONE)
            error, counts = await read_errors(env)
            env.log.info(f"ERROR {error:#05x}, LATE count {counts[rm.COUNT_LATE]}")
            assert error == 1 << rm.ERR_LATE and counts[rm.COUNT_LATE] == 1
            assert sum(counts) == 1

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_longest_burst_at_the_bound(TopTest):
    """The longest on-time burst of one-sample windows, and one instruction more.

    The first tone and the drive-free queues hold the longest burst that the
    rate bound allows: ten windows from sample 0, and eleven from sample 8w + 7
    in the middle of the run. The last tone holds one window more than the
    aligned burst, which makes exactly one instruction late: the one that the
    rate bound names."""

    sequence = LongestBurstAtTheBoundSequence


def load_channel(s, rng, channel, waves=4):
    """Envelope with a strong first sample at every waveform start."""
    count = 16 * waves
    phase = np.cumsum(rng.uniform(0.1, 0.4, count))
    magnitude = 9000 + 9000 * rng.random(count)
    magnitude[::16] = 20000
    samples = list(zip(np.round(magnitude * np.cos(phase)).astype(int).tolist(),
                       np.round(magnitude * np.sin(phase)).astype(int).tolist()))
    s.envelope(channel, samples)
    for wave in range(waves):
        s.waveform(channel, wave, wave, 16)
    s.push_drive(channel, rm.set_phase(0, (2 * channel + 1) << 28))
    s.push_drive(channel, rm.set_freq(0, (channel % 8) << 29))


def first_pulse_cycle(env, channel, after):
    for cycle in range(after, len(env.dac) + 1):
        word = env.dac_word(cycle, channel)
        if word is not None and any(word):
            return cycle
    return None


def feedback_latency(env, prediction, channel, close_word):
    """Cycles from the close word's ADC cycle to the first nonzero DAC word of the
    channel, once the model shows that the pulse's first sample is far from zero."""
    run = prediction.runs[0]
    first = 8 * (close_word + rm.FEEDBACK_LATENCY)
    ideal = prediction.players[(0, channel)].ideal
    assert abs(ideal[first]) > 4 * dsp.PLAYER_TOLERANCE, f"channel {channel}: first sample {ideal[first]:.1f}"
    seen = first_pulse_cycle(env, channel, run.cycle_of_word(close_word) + 1)
    return None if seen is None else seen - run.cycle_of_word(close_word)


class WaitOnABurstOfClosesSequence(TopSequence):
    async def body(self):
        rng = rng_for(7)
        levels = np.zeros(8 * 300, dtype=np.int64)
        levels[800:802] = 8000
        levels[802:804] = -8000
        levels[804:806] = 8000
        levels[816:824] = -8000
        adc = AdcStimulus(BUILD.n_lines, {0: levels})
        env = self.bench(adc)
        await env.start()
        arms = {0: (800, 100, 1), 1: (803, 100, 1), LAST_CHANNEL: (806, 102, 0)}

        async def steps():
            s = Script(BUILD)
            s.discriminator(0, shift=8, coef_a=1, coef_b=0, thr0=0, thr1=(1 << 47) - 1)
            for channel, (sample, _, state) in arms.items():
                load_channel(s, rng, channel)
                s.entry(channel % 60, 1, state, {channel: 1 + channel % 3})
                s.push_drive(channel, rm.wait_branch(sample, 1, channel % 60, channel % 60, 40))
            for start, length in ((800, 2), (802, 2), (804, 2), (816, 8)):
                s.push_tone(0, rm.window(start, length))
            prediction = await start_and_run(env, s, 160, "wait_on_a_burst_of_closes")
            check_records(env.log, prediction, 0, [(800, 801, ""), (802, 803, ""), (804, 805, ""), (816, 823, "")])
            states = [r.state for r in prediction.records[0]]
            assert states == [1, 0, 1, 0], f"states {states}"
            run = prediction.runs[0]
            for arm in prediction.arms:
                sample, word, state = arms[arm.channel]
                env.log.info(arm.describe())
                assert arm.satisfied_word == word and arm.taken and arm.starts == [(arm.channel, 1 + arm.channel % 3,
                                                                                    word + rm.FEEDBACK_LATENCY)]
                latency = feedback_latency(env, prediction, arm.channel, word)
                env.log.info(f"channel {arm.channel}: wait from sample {sample}, close word {word},"
                             f" first DAC sample {latency} cycles after the close word")
                assert latency == rm.FEEDBACK_LATENCY
            await expect_clean(env, prediction)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_wait_on_a_burst_of_closes(TopTest):
    """Waits whose offset lies before, between and after the closes of one word.

    Tone 0 closes windows at 801, 803 and 805 with states 1, 0 and 1 and then
    one at 823 with state 0 (F = 0, so the state is the sign of the ADC sum).
    Channel 0 waits from sample 800 and channel 1 from 803, and both take the
    last close of word 100. The last channel waits from 806 and takes the window
    that closes in word 102. Each taken entry starts a pulse 32 words after the
    close word."""

    sequence = WaitOnABurstOfClosesSequence


async def write_at(env, cycle, addr, data, delay):
    """One write driven so that it is accepted in `cycle`, given the port's delay from
    the edge at which it is driven to its acceptance."""
    await env.to_edge(cycle - delay)
    accepted, resp = await env.raw_write(addr, data)
    return accepted


async def write_delay(env):
    """Cycles from the edge at which a write is driven to its acceptance, measured
    with a write to the read-only ID register."""
    edge = env.edge() + 2
    await env.to_edge(edge)
    accepted, _ = await env.raw_write(rm.REG_ID, 0)
    return accepted - edge


class StopInABurstSequence(TopSequence):
    async def body(self):
        rng = rng_for(8)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 160))
        env = self.bench(adc)
        await env.start()
        stop_word = 90

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in tones_under_test():
                program = Program(tone)
                program.set_freq(0, int(rng.integers(1 << 32)))
                program.window(8 * 80, 16)
                for offset in range(6):
                    program.window(8 * stop_word + offset, 1)
                program.window(8 * stop_word + 6, 10)
                program.window(8 * stop_word + 16, 4)
                program.integrated = program.windows[:7] + [(8 * stop_word + 6, 2)]
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            await load(env, s)
            delay = await write_delay(env)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]
            stop = await write_at(env, run.cycle_of_word(stop_word) - 2, rm.REG_CTRL, rm.CTRL_STOP, delay)
            env.log.info(f"write delay {delay} cycles, STOP accepted in cycle {stop}, W = {stop - run.w0}")
            prediction = await verify(env, "stop_in_a_burst")
            assert prediction.runs[0].stop_word == stop_word, f"stop word {prediction.runs[0].stop_word}"
            for program in programs:
                expected = [(640, 655, "")] + [(8 * stop_word + k, 8 * stop_word + k, "") for k in range(6)]
                expected.append((8 * stop_word + 6, 8 * stop_word + 7, "A"))
                check_records(env.log, prediction, program.tone, expected)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_stop_in_a_burst(TopTest):
    """STOP whose stop word holds six one-sample windows and the start of a longer
    one: the six give normal results, the open one ends ABORTED on the stop
    word's last sample, and the windows after it give none."""

    sequence = StopInABurstSequence


SET_A = dict(shift=0, coef_a=1, coef_b=0, thr0=0, thr1=1 << 40)
SET_B = dict(shift=0, coef_a=-1, coef_b=0, thr0=0, thr1=-(1 << 40))


class CommitAroundABurstSequence(TopSequence):
    async def body(self):
        rng = rng_for(9)
        offsets = list(range(-20, 37))
        spacing = 60
        first_word = 40
        words = first_word + spacing * len(offsets) + 40
        adc = AdcStimulus(BUILD.n_lines,
                          {line: clip16(rng.uniform(80, 250, 8 * words)) for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        burst_tones = [LAST_TONE, LAST_TONE - 1]

        async def steps():
            s = Script(BUILD)
            bursts = [first_word + spacing * k for k in range(len(offsets))]
            owner = [burst_tones[k % 2] for k in range(len(bursts))]
            for tone in burst_tones:
                s.discriminator(tone, **SET_A)
                program = Program(tone)
                for word, burst_tone in zip(bursts, owner):
                    if burst_tone == tone:
                        for offset in range(8):
                            program.window(8 * word + offset, 1)
                assert first_late(program.words()) is None
                program.push(s)
            await load(env, s)
            delay = await write_delay(env)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]
            achieved = []
            for index, (word, offset) in enumerate(zip(bursts, offsets)):
                tone = owner[index]
                chosen = SET_B if (index // 2) % 2 == 0 else SET_A
                shadow = Script(BUILD)
                shadow.discriminator(tone, **chosen)
                writes = [(a, d) for _, a, d in shadow.ops[:-1]]
                await env.to_edge(max(env.edge() + 1, run.cycle_of_word(word) + offset - 55))
                await env.write_burst(writes)
                commit = await write_at(env, run.cycle_of_word(word) + offset, rm.disc_addr(tone, rm.DISC_COMMIT), 1,
                                        delay)
                achieved.append(commit - run.cycle_of_word(word))
            env.log.info(f"commits landed at offsets {achieved[0]} to {achieved[-1]} from their burst's ADC cycle")
            assert achieved == offsets, f"commit offsets {achieved}"
            await env.until_word(words - 20)
            prediction = await verify(env, "commit_around_a_burst")
            records = {tone: prediction.records[tone] for tone in burst_tones}
            for tone in burst_tones:
                assert len(records[tone]) == 8 * owner.count(tone)
                assert all(r.observed is not None for r in records[tone])
            for index, offset in enumerate(offsets):
                tone = owner[index]
                position = owner[:index].count(tone)
                burst = records[tone][8 * position:8 * position + 8]
                seen = {(r.observed.state, r.observed.leak) for r in burst}
                allowed = {(r.state, r.leak) for r in burst if len(r.states) == 1}
                env.log.info(f"commit at offset {offset:+d}: records judged {sorted(seen)},"
                             f" the model allows {sorted({(s, l) for r in burst for s in r.states for l in r.leaks})}")
                assert seen <= {(1, 0), (0, 1)}, f"offset {offset}: a record judged by a mixed set"
                if offset <= -rm.DISC_COMMIT_SEEN or offset >= rm.DISC_COMMIT_UNSEEN:
                    assert len(allowed) == 1 and seen == allowed

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class test_commit_around_a_burst(TopTest):
    """A settings COMMIT in each cycle around a burst of eight closes in one word.

    Every burst has eight one-sample windows on a positive level, so set A gives
    state 1 and leakage 0 and set B state 0 and leakage 1, while a mix of the two
    would give 1 and 1 or 0 and 0. The commits alternate A and B, one per burst,
    at offsets from 20 cycles before to 36 cycles after the burst's ADC cycle.
    The bursts alternate between two tones, because 57 bursts of eight windows
    would overflow one queue of 256 instructions."""

    sequence = CommitAroundABurstSequence


class StallDuringABurstSequence(TopSequence):
    async def body(self):
        rng = rng_for(10)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 900))
        env = self.bench(adc)
        await env.start()
        window = {}

        def pauses():
            while True:
                cycle = env.edge() + 1
                yield bool(window) and window["from"] <= cycle < window["to"]

        env.stream.set_pause_generator(pauses())

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in range(BUILD.n_tones):
                train = ToneTrain(rng, first_sample=8 * 20 + int(rng.integers(8)), longest=40, long_share=0.1,
                                  gap_share=0.1)
                train.fill(90, burst_share=0.4)
                program = Program.from_train(tone, train)
                program.instructions.insert(0, rm.set_freq(0, int(rng.integers(1 << 32))))
                program.freq_cmds.insert(0, (0, program.instructions[0].arg))
                assert first_late(program.words()) is None
                programs.append(program)
            program_settings(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]
            window.update({"from": run.cycle_of_word(60), "to": run.cycle_of_word(160)})
            env.log.info(f"tready low from cycle {window['from']} to {window['to'] - 1}")
            end = max(start + length for p in programs for start, length in p.windows)
            await env.until_word((end >> 3) + 40)
            prediction = await verify(env, "stall_during_a_burst")
            drops, _ = await env.read(rm.REG_COUNT_BASE + 4 * rm.COUNT_DROP)
            total = sum(len(v) for v in prediction.records.values())
            received = sum(r.observed is not None for v in prediction.records.values() for r in v)
            env.log.info(f"{total} windows: {received} records received and {drops} dropped")
            assert drops > 0 and received + drops == total

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class test_stall_during_a_burst(TopTest):
    """The result stream stalls while every tone runs bursts of short windows: every
    window gives one record or one counted drop, in window order per tone."""

    sequence = StallDuringABurstSequence


class BranchAsTheStreamStallsSequence(TopSequence):
    async def body(self):
        rng = rng_for(11)
        levels = {line: clip16(rng.normal(0, 3000, 8 * 400)) for line in range(BUILD.n_lines)}
        levels[0][8 * 99:8 * 101] = 9000
        adc = AdcStimulus(BUILD.n_lines, levels)
        env = self.bench(adc)
        await env.start()
        close_word = 100
        window = {}

        def pauses():
            while True:
                cycle = env.edge() + 1
                yield bool(window) and window["from"] <= cycle < window["to"]

        env.stream.set_pause_generator(pauses())

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in range(BUILD.n_tones):
                program = Program(tone)
                # F = 0 on tone 0 keeps its state the sign of the ADC sum
                if tone:
                    program.set_freq(0, int(rng.integers(1 << 32)))
                for word in range(98, 101):
                    for offset in (0, 3, 6):
                        program.window(8 * word + offset, 1 if offset < 6 else 2)
                # Records keep coming at one a word while the stream stalls
                for word in range(101, 140):
                    program.window(8 * word, 8)
                assert first_late(program.words()) is None
                programs.append(program)
            settings = program_settings(s, rng, adc, programs[1:])
            s.discriminator(0, shift=8, coef_a=1, coef_b=0, thr0=0, thr1=(1 << 47) - 1)
            env.log.info(f"discriminators: tone 0 by the sign of I, others {len(settings)} settled sets")
            for program in programs:
                program.push(s)
            load_channel(s, rng, LAST_CHANNEL)
            s.entry(5, 1, 1, {LAST_CHANNEL: 2})
            s.push_drive(LAST_CHANNEL, rm.wait_branch(8 * close_word + 6, 1, 5, 5, 30))
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[-1]
            # The outcome is decided by the hand-off cycle, W + 20
            decision = run.cycle_of_word(close_word) + rm.HANDOFF
            window.update({"from": decision, "to": decision + 120})
            env.log.info(f"tready low from cycle {decision}, the hand-off cycle of close word {close_word}")
            await env.until_word(close_word + 200)
            prediction = await verify(env, "branch_as_the_stream_stalls")
            (arm,) = prediction.arms
            env.log.info(arm.describe())
            assert arm.taken and arm.satisfied_word == close_word
            latency = feedback_latency(env, prediction, LAST_CHANNEL, close_word)
            env.log.info(f"first DAC sample of the conditional pulse {latency} cycles after the close word")
            assert latency == rm.FEEDBACK_LATENCY
            drops, _ = await env.read(rm.REG_COUNT_BASE + 4 * rm.COUNT_DROP)
            total = sum(len(v) for v in prediction.records.values())
            received = sum(r.observed is not None for v in prediction.records.values() for r in v)
            env.log.info(f"{total} windows: {received} records received and {drops} dropped")
            assert drops > 0 and received + drops == total

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class test_branch_as_the_stream_stalls(TopTest):
    """A branch decided in the cycle in which the stream stalls, behind a burst of
    short windows on the awaited tone and on every other tone: the pulse leaves
    32 cycles after the close word, and the records wait or are dropped and counted."""

    sequence = BranchAsTheStreamStallsSequence
