"""The pre-roll after START at the ports of etq_top."""

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from base_test import TopSequence, TopTest
from env import verify
from model import dsp
from model import regmap as rm
from model.readout import NcoLaw, outcome_options
from model.registers import DiscSettings
from model.script import Script
from model.sequencer import first_late
from model.stimulus import AdcStimulus
from windows_lib import BUILD, load, noise, read_errors, rng_for

LAST_TONE = BUILD.n_tones - 1
LAST_CHANNEL = BUILD.n_drive - 1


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


def window_integrals(adc, tone, freq_cmds, phase_cmds, windows):
    law = NcoLaw(0, 0, freq_cmds, phase_cmds)
    out = []
    for start, length in windows:
        samples = np.arange(start, start + length, dtype=np.int64)
        c, s = law.carrier(samples)
        x = adc.effective(BUILD.line_of(tone), start, start + length - 1)
        i_sum, q_sum = dsp.integrate_ideal(x, c, s)
        out.append((i_sum, q_sum, float(dsp.integral_tolerance(length))))
    return out


def settled_settings(values):
    """Settings that put both thresholds far below every projection: state 1 and
    leakage 1 for every window, with I alone projected at a shift that keeps it
    inside 24 bits."""
    largest = max(max(abs(i), abs(q)) + tol for i, q, tol in values)
    shift = int(min(dsp.SHIFT_MAX, max(0, int(largest).bit_length() - 22)))
    settings = DiscSettings(shift, 1, 0, -(1 << 46), -(1 << 46))
    for i_sum, q_sum, tol in values:
        states, leaks = outcome_options(i_sum, q_sum, tol, settings)
        assert states == {1} and leaks == {1}
    return settings


def log_issues(env, prediction, queues):
    for queue in queues:
        for issue in prediction.queues[queue].issues:
            run = issue.run
            where = "idle" if run is None or issue.cycle < run.first else f"W = {issue.cycle - run.w0}"
            env.log.info(f"queue {queue}: {issue.instr.describe()} issued {where}: {issue.status}"
                         + (f", late to {issue.word}.{issue.offset}" if issue.late else ""))


def check_windows(env, prediction, tone, windows, run=0):
    records = [r for r in prediction.records[tone] if r.run == run]
    got = [(r.start, r.count, r.truncated, r.aborted) for r in records]
    want = [(start, length, False, False) for start, length in windows]
    assert got == want, f"tone {tone}: model windows {got}, program {want}"
    for number, record in enumerate(records):
        assert record.seq == number and record.observed is not None, f"{record.describe()}: no record"
        assert len(record.states) == 1 and len(record.leaks) == 1
    env.log.info(f"tone {tone}: {len(records)} records on their samples, worst integral error"
                 f" {max(r.integral_error(r.observed) for r in records):.4f} of the bound")


def first_pulse_sample(env, prediction, channel, run=0):
    """First nonzero DAC sample of a channel in a run, as a sample number."""
    first = prediction.runs[run]
    for cycle in range(first.first, len(env.dac) + 1):
        word = env.dac_word(cycle, channel)
        if word is not None and any(word):
            offset = next(k for k, v in enumerate(word) if v)
            return 8 * (cycle - first.w0) + offset
    return None


def check_pulse_edge(env, prediction, channel, sample, run=0):
    """The model starts the channel's first pulse on the sample with a first DAC
    sample far from zero, so the DAC check pins the pulse to its sample, and the
    port shows it there."""
    player = prediction.players[(run, channel)]
    assert player.starts and player.starts[0].sample == sample, f"channel {channel}: starts {player.starts[:1]}"
    ideal = player.ideal
    assert abs(ideal[sample]) > 4 * dsp.PLAYER_TOLERANCE, f"channel {channel}: first sample {ideal[sample]:.1f}"
    assert np.isnan(ideal[:sample]).all()
    seen = first_pulse_sample(env, prediction, channel, run)
    env.log.info(f"channel {channel}: first DAC sample on sample {seen}, model {ideal[sample]:.0f}")
    assert seen == sample


class CommandsOnWordZeroSequence(TopSequence):
    async def body(self):
        rng = rng_for(1)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 80))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            tone_windows = {}
            # Spread the groups over every sample of word 0
            spread = [(k * 7) // max(1, BUILD.n_tones - 1) for k in range(BUILD.n_tones)]
            for tone in range(BUILD.n_tones):
                sample = spread[tone]
                freq = int(rng.integers(1 << 32))
                phase = int(rng.integers(1 << 32))
                length = int(rng.integers(1, 30))
                s.push_tone(tone, rm.set_phase(sample, phase))
                s.push_tone(tone, rm.window(sample, length))
                s.push_tone(tone, rm.set_freq(sample + 40, freq))
                s.push_tone(tone, rm.window(sample + 40, length))
                windows = [(sample, length), (sample + 40, length)]
                values = window_integrals(adc, tone, [(sample + 40, freq)], [(sample, phase)], windows)
                settings = settled_settings(values)
                s.discriminator(tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0, settings.thr1)
                tone_windows[tone] = windows
            spread = [(k * 7) // max(1, BUILD.n_drive - 1) for k in range(BUILD.n_drive)]
            for channel in range(BUILD.n_drive):
                sample = spread[channel]
                load_channel(s, rng, channel)
                s.push_drive(channel, rm.set_freq(sample, (1 + channel % 7) << 29))
                s.push_drive(channel, rm.set_phase(sample, (2 * channel + 1) << 28))
                s.push_drive(channel, rm.play(sample, channel % 4))
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            env.log.info("started, running to word 60")
            await env.until_word(60)
            prediction = await verify(env, "commands_on_word_zero")
            log_issues(env, prediction, [0, rm.DRIVE_QUEUE_FIRST])
            for queue, model in prediction.queues.items():
                for issue in model.issues:
                    assert issue.status == "command" and not issue.late, f"queue {queue}: {issue.instr.describe()}"
            for tone, windows in tone_windows.items():
                check_windows(env, prediction, tone, windows)
            for channel in range(BUILD.n_drive):
                check_pulse_edge(env, prediction, channel, spread[channel])
            error, counts = await read_errors(env)
            assert error == 0 and not any(counts), f"ERROR {error:#05x}, counters {counts}"

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_commands_on_word_zero(TopTest):
    """A PLAY, a WINDOW and a SET_PHASE on sample 0, and groups on samples 1 to 7 of
    word 0, pushed before START: each acts on its own sample with no error."""

    sequence = CommandsOnWordZeroSequence


class FullReserveOnWordZeroSequence(TopSequence):
    async def body(self):
        rng = rng_for(2)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 60))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            plans = {0: 7, LAST_TONE: 8}
            for tone, count in plans.items():
                freq = int(rng.integers(1 << 32))
                phase = int(rng.integers(1 << 32))
                program = [rm.set_freq(0, freq), rm.set_phase(0, phase)] + [rm.window(k, 1) for k in range(count)]
                env.log.info(f"tone {tone}: {len(program)} instructions on word 0, rate bound names"
                             f" {first_late([i.word for i in program])} as first late")
                for instr in program:
                    s.push_tone(tone, instr)
                windows = [(k, 1) for k in range(count)]
                if count == 8:
                    windows[7] = (15, 1)
                values = window_integrals(adc, tone, [(0, freq)], [(0, phase)], windows)
                settings = settled_settings(values)
                s.discriminator(tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0, settings.thr1)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(50)
            prediction = await verify(env, "full_reserve_on_word_zero")
            log_issues(env, prediction, [LAST_TONE])
            run = prediction.runs[0]
            for tone, count in plans.items():
                issues = prediction.queues[tone].issues
                late = [index for index, issue in enumerate(issues) if issue.late]
                assert late == ([] if count == 7 else [9]), f"tone {tone}: late {late}"
                windows = [(k, 1) for k in range(count)]
                if late:
                    tenth = issues[9]
                    assert tenth.cycle == run.first + 1 and tenth.sample == 15
                    windows[7] = (15, 1)
                check_windows(env, prediction, tone, windows)
            error, counts = await read_errors(env)
            env.log.info(f"ERROR {error:#05x}, LATE count {counts[rm.COUNT_LATE]}")
            assert error == 1 << rm.ERR_LATE and counts[rm.COUNT_LATE] == 1 and sum(counts) == 1

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_full_reserve_on_word_zero(TopTest):
    """Nine instructions on word 0 are on time and the tenth is late.

    Tone 0 holds a SET_FREQ, a SET_PHASE and seven one-sample windows on word 0.
    The last tone holds the same and one window more on sample 7. That tenth
    instruction issues in the second pre-roll cycle (W = -15), so it takes
    effect on word 1 at its own offset, sample 15, with LATE."""

    sequence = FullReserveOnWordZeroSequence


def word_zero_settings(s, adc, tone):
    values = window_integrals(adc, tone, [(0, 5 << 27)], [], [(0, 24), (24, 9)])
    settings = settled_settings(values)
    s.discriminator(tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0, settings.thr1)


def word_zero_pushes(s, channel, tone):
    """A pulse and two windows from sample 0."""
    s.push_drive(channel, rm.play(0, 1))
    s.push_tone(tone, rm.set_freq(0, 5 << 27))
    s.push_tone(tone, rm.window(0, 24))
    s.push_tone(tone, rm.window(24, 9))


class StopInThePreRollSequence(TopSequence):
    async def body(self):
        rng = rng_for(3)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 80))
        env = self.bench(adc)
        await env.start()
        channel, tone = LAST_CHANNEL, LAST_TONE

        async def steps():
            s = Script(BUILD)
            load_channel(s, rng, channel)
            word_zero_settings(s, adc, tone)
            word_zero_pushes(s, channel, tone)
            await load(env, s)
            await env.cycles(10)
            start, stop = await env.write_burst([(rm.REG_CTRL, rm.CTRL_START), (rm.REG_CTRL, rm.CTRL_STOP)])
            first = env.timebase.runs[0]
            env.log.info(f"START in cycle {start}, STOP in cycle {stop}, stop word {first.stop_word}")
            assert first.first <= stop + 2 < first.w0, "the STOP did not land in the pre-roll"
            status = []
            for _ in range(3):
                status.append(await env.raw_read(rm.REG_STATUS))
            await env.cycles(rm.STOP_DRAIN + 10)

            # Second run with the same program
            word_zero_pushes(s, channel, tone)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(60)
            prediction = await verify(env, "stop_in_the_pre_roll", check_values=True)
            log_issues(env, prediction, [tone, rm.DRIVE_QUEUE_FIRST + channel])
            env.log.info(f"STATUS after the STOP: {[hex(v) for v, _ in status]}")
            assert [r.run for r in prediction.records[tone]] == [1, 1], "a window of the stopped run gave a result"
            check_windows(env, prediction, tone, [(0, 24), (24, 9)], run=1)
            dac_first = [c for c in range(prediction.runs[0].first, prediction.runs[1].first)
                         if env.dac_word(c, channel) and any(env.dac_word(c, channel))]
            assert not dac_first, f"DAC words in the stopped run at cycles {dac_first[:4]}"
            check_pulse_edge(env, prediction, channel, 0, run=1)
            dropped = [d for d in prediction.queues[tone].discards if d.reason == "stop"]
            env.log.info(f"{len(dropped)} tone instructions issued for the stopped run and discarded")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_stop_in_the_pre_roll(TopTest):
    """STOP during the pre-roll: nothing plays, no window opens, and the next run is normal."""

    sequence = StopInThePreRollSequence


class StartHeldInTheDrainSequence(TopSequence):
    async def body(self):
        rng = rng_for(4)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 200))
        env = self.bench(adc)
        await env.start()
        channel, tone = 0, 0

        async def steps():
            s = Script(BUILD)
            load_channel(s, rng, channel)
            word_zero_settings(s, adc, tone)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(30)

            # STOP, then START at once, then the program, all inside the drain
            stop, _ = await env.write_burst([(rm.REG_CTRL, rm.CTRL_STOP), (rm.REG_CTRL, rm.CTRL_START)])
            word_zero_pushes(s, channel, tone)
            await load(env, s)
            first, second = env.timebase.runs
            assert env.edge() < first.drain_end, "the program was not pushed inside the drain"
            env.log.info(f"STOP in cycle {stop}, held START in cycle {second.start_accept},"
                         f" pre-roll from cycle {second.first}, W = 0 in cycle {second.w0}")
            await env.until_word(60)
            prediction = await verify(env, "start_held_in_the_drain", check_values=True)
            log_issues(env, prediction, [tone, rm.DRIVE_QUEUE_FIRST + channel])
            second = prediction.runs[1]
            assert second.held and second.first == stop + 67 and second.w0 == stop + 83
            check_windows(env, prediction, tone, [(0, 24), (24, 9)], run=1)
            check_pulse_edge(env, prediction, channel, 0, run=1)
            for queue in (tone, rm.DRIVE_QUEUE_FIRST + channel):
                assert not any(issue.late for issue in prediction.queues[queue].issues)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_start_held_in_the_drain(TopTest):
    """START during the drain is held, and its run reads W = 0 in cycle A + 83,
    A being the STOP write, with a program on word 0 pushed in the drain."""

    sequence = StartHeldInTheDrainSequence


class TimeInThePreRollSequence(TopSequence):
    async def body(self):
        env = self.bench()
        await env.start()

        async def steps():
            await env.cycles(5)
            (start,) = await env.write_burst([(rm.REG_CTRL, rm.CTRL_START)])
            values = []
            while env.edge() < start + 2 + rm.PREROLL + 6:
                low = await env.raw_read(rm.REG_TIME_LO)
                high = await env.raw_read(rm.REG_TIME_HI)
                values.append((low[0], high[0]))
            env.log.info(f"START in cycle {start}; TIME_LO and TIME_HI pairs read: "
                         + ", ".join(f"{lo:#010x}:{hi:#010x}" for lo, hi in values))
            await verify(env, "time_in_the_pre_roll", check_values=True)
            negative = [(lo, hi) for lo, hi in values if hi == 0xFFFFFFFF]
            assert negative and all(lo >= 0xFFFFFF80 and lo % 8 == 0 for lo, _ in negative)
            assert any(hi == 0 for _, hi in values[-2:]), "no read after W = 0"

        await env.run(steps(), max_cycles=5000)


@pyuvm.test()
class test_time_in_the_pre_roll(TopTest):
    """TIME_LO and TIME_HI read 8W modulo 2^64 in the pre-roll, W from -16 to -1."""

    sequence = TimeInThePreRollSequence


class StartInTheFirstCycleAfterResetSequence(TopSequence):
    async def body(self):
        rng = rng_for(6)
        adc = AdcStimulus(BUILD.n_lines, noise(rng, 160))
        env = self.bench(adc)
        await env.start()
        tone = LAST_TONE
        accepted = []

        def high(handle):
            try:
                return int(handle.value) == 1
            except ValueError:
                return False

        async def release():
            dut = env.dut
            dut.i_rst_n.value = 1
            dut.i_s_axil_awaddr.value = rm.REG_CTRL
            dut.i_s_axil_awprot.value = 0
            dut.i_s_axil_awvalid.value = 1
            dut.i_s_axil_wdata.value = rm.CTRL_START
            dut.i_s_axil_wstrb.value = 0xF
            dut.i_s_axil_wvalid.value = 1
            aw_done = w_done = False
            for _ in range(10):
                await RisingEdge(dut.i_clk)
                if not aw_done and high(dut.o_s_axil_awready):
                    aw_done = True
                    dut.i_s_axil_awvalid.value = 0
                if not w_done and high(dut.o_s_axil_wready):
                    w_done = True
                    dut.i_s_axil_wvalid.value = 0
                if aw_done and w_done:
                    accepted.append(env.edge())
                    break
            await env.cycles(3)
            env.axil.write_if.b_channel.clear()

        async def steps():
            await env.cycles(20)
            await env.reset(cycles=10, release=release)
            release_cycle = env.reset_release
            env.log.info(f"reset ends: first cycle sampling i_rst_n high {release_cycle},"
                         f" START offered in cycle {release_cycle} and accepted in {accepted}")

            # Read STATUS and TIME in the pre-roll, then place windows that show where word 0 fell
            for addr in (rm.REG_STATUS, rm.REG_TIME_LO, rm.REG_TIME_HI):
                await env.raw_read(addr)
            s = Script(BUILD)
            windows = [(8 * 100 + 3, 5), (8 * 100 + 8, 1)]
            values = window_integrals(adc, tone, [(8 * 99, 7 << 26)], [], windows)
            settings = settled_settings(values)
            s.discriminator(tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0, settings.thr1)
            s.push_tone(tone, rm.set_freq(8 * 99, 7 << 26))
            for start, length in windows:
                s.push_tone(tone, rm.window(start, length))
            await load(env, s)
            await env.until_word(140)
            prediction = await verify(env, "start_in_the_first_cycle_after_reset", check_values=True)
            run = prediction.runs[0]
            env.log.info(f"pre-roll from cycle {run.first}, W = 0 in cycle {run.w0}")
            assert accepted == [release_cycle + 1], "the START was not accepted one cycle after it was offered"
            assert run.start_accept == release_cycle + 1 and run.w0 == release_cycle + 1 + rm.START_TO_WORD0
            check_windows(env, prediction, tone, windows)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_start_in_the_first_cycle_after_reset(TopTest):
    """A START offered in the first cycle after reset ends is accepted one cycle
    later, and its pre-roll and word 0 follow from that cycle."""

    sequence = StartInTheFirstCycleAfterResetSequence


class ConvertersInThePreRollSequence(TopSequence):
    async def body(self):
        rng = rng_for(7)
        data = noise(rng, 60)
        valid = {line: np.array([False] + [True] * 59) for line in range(BUILD.n_lines)}
        adc = AdcStimulus(BUILD.n_lines, data, valid, preroll_valid=False, preroll_fill=0x5A5A)
        env = self.bench(adc)
        await env.start()
        all_ready = (1 << BUILD.n_drive) - 1

        def dac_ready(cycle):
            run = env.timebase.runs[0] if env.timebase.runs else None
            if run is not None and run.first <= cycle <= run.w0:
                return 0
            return all_ready

        env.dac_ready = dac_ready

        async def steps():
            s = Script(BUILD)
            windows = {tone: [(tone % 8, 12), (24 + tone % 8, 20)] for tone in range(BUILD.n_tones)}
            for tone, tone_windows in windows.items():
                s.push_tone(tone, rm.set_freq(0, (1 + tone) << 27))
                for start, length in tone_windows:
                    s.push_tone(tone, rm.window(start, length))
                values = window_integrals(adc, tone, [(0, (1 + tone) << 27)], [], tone_windows)
                settings = settled_settings(values)
                s.discriminator(tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0, settings.thr1)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            run = env.timebase.runs[0]
            env.log.info(f"ADC tvalid low and DAC tready low from cycle {run.first} to {run.w0 - 1}, and in cycle"
                         f" {run.w0} (W = 0)")
            await env.until_word(40)
            prediction = await verify(env, "converters_in_the_pre_roll")
            for tone, tone_windows in windows.items():
                check_windows(env, prediction, tone, tone_windows)
            error, counts = await read_errors(env)
            env.log.info(f"ERROR {error:#05x}, ADC_GAP {counts[rm.COUNT_ADC_GAP]},"
                         f" DAC_STALL {counts[rm.COUNT_DAC_STALL]}")
            assert counts[rm.COUNT_ADC_GAP] == BUILD.n_lines and counts[rm.COUNT_DAC_STALL] == BUILD.n_drive
            assert error == (1 << rm.ERR_ADC_GAP) | (1 << rm.ERR_DAC_STALL)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_converters_in_the_pre_roll(TopTest):
    """ADC words with tvalid low and DAC tready low in every pre-roll cycle are
    neither used nor counted, and counting starts at W = 0: one ADC gap per line
    and one DAC stall per channel in that cycle."""

    sequence = ConvertersInThePreRollSequence
