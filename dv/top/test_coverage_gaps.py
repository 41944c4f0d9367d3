"""Scenarios that reach the rarer branches and cover points."""

import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from base_test import TopSequence, TopTest
from env import _int, verify
from model import regmap as rm
from model.block import BlockModel
from model.stimulus import AdcStimulus
from scoreboard import Checker, DacScoreboard, ResultScoreboard
from test_control_lib import (BUILD, H, check_all, envelope_writes, push_instr, read_many, rng_for,
                              smooth_envelope, tone_signal)
from test_control_reset import drive_queue, setup, traffic
from test_feedback_lib import ArmPlan, Bench, check_plan, single_tone_table

N = BUILD.n_drive
TONE_FREQ = rm.freq_word(0.0625)
LAST_CHANNEL = N - 1


async def run_program(sequence, bench, name, end_word=None, check_values=True):
    """Load a bench program, start, carry out its timed work, then check every port and
    every register read against the model."""
    env = sequence.bench(bench.adc())
    await env.start()
    end_word = end_word or bench.end_word()
    script = bench.script()
    writes = sum(1 for op in script.ops if op[0] == "write")
    budget = 4 * writes + end_word + 200 * len(bench.timed) + rm.STOP_DRAIN + 3000

    async def steps():
        env.log.info(f"{name}: {writes} setup writes, {len(bench.windows)} windows, {len(bench.arms)} waits,"
                     f" run to word {end_word}")
        await env.perform(script)
        await env.write(rm.REG_CTRL, rm.CTRL_START)
        for word, _, action in sorted(bench.timed, key=lambda item: item[:2]):
            await env.until_word(word)
            await action(env)
        await env.until_word(end_word)
        return await verify(env, name, check_values=check_values)

    prediction = await env.run(steps(), max_cycles=budget)
    return env, prediction


def counter_of(prediction, index):
    low, high = prediction.counters[index]
    assert low == high, f"model gives {rm.COUNT_NAMES[index]} {low}..{high}"
    return low


# Branch table and waits

class EntrySixtyWinsSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 901, table=False)
        tone = 3
        channel = 5 % N
        bench.set_entry(60, 1 << tone, 1 << tone, {channel: 1})
        bench.set_entry(61, 0, 0, {channel: 2})
        bench.window(tone, 8 * 44 + 2, 6, state=1)
        bench.window(tone, 8 * 84 + 5, 6, state=0)
        first = bench.arm(ArmPlan(0, 8 * 40 + 1, (tone,), first=60, last=63), timeout_margin=20)
        second = bench.arm(ArmPlan(0, 8 * 80 + 6, (tone,), first=60, last=63), timeout_margin=20)
        env, prediction = await run_program(self, bench, "entry_sixty_wins")
        problems = check_plan(env, bench, prediction)
        env.log.info(f"arms won by entries {first.entry} and {second.entry}")
        assert not problems, f"{len(problems)} waits resolve otherwise than planned"
        assert (first.entry, second.entry) == (60, 61)


@pyuvm.test()
class entry_sixty_wins(TopTest):
    """Entry 60 wins an arm whose range starts at 60 when tone 3 reads 1, and entry 61,
    which matches every result, wins when it reads 0."""

    sequence = EntrySixtyWinsSequence


class TimeoutWithLongSkipSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 902, table=False)
        single_tone_table(bench)
        tone = 2
        channel = 1
        # The wait's tone has no window, so it times out
        bench.window(3, 8 * 30 + 1, 8, state=1)
        arm = bench.arm(ArmPlan(channel, 8 * 30 + 3, (tone,), first=0, last=15, timeout=24, skip=4))
        resume = 30 + 24 + rm.HANDOFF
        plays = [rm.play(8 * (resume + 40 + 5 * k) + k, k % 4) for k in range(6)]
        bench.drive[channel] += plays
        env, prediction = await run_program(self, bench, "timeout_with_long_skip", end_word=resume + 100)
        problems = check_plan(env, bench, prediction)
        model = arm.tags.get("model")
        started = sorted(s.sample for s in prediction.players[(0, channel)].starts)
        env.log.info(f"arm timed out {arm.timed_out} (model {model.timed_out if model else None}),"
                     f" pulses started on samples {started}")
        assert not problems, f"{len(problems)} waits resolve otherwise than planned"
        assert arm.timed_out and model is not None and model.timed_out
        assert len(started) == len(plays), "the model does not play every PLAY after the timeout"
        assert counter_of(prediction, rm.COUNT_TIMEOUT) == 1 and counter_of(prediction, rm.COUNT_LATE) == 0


@pyuvm.test()
class timeout_with_long_skip(TopTest):
    """A WAIT_BRANCH with a skip of 4 times out, and the queue goes on with the next
    instruction, so every PLAY after it plays."""

    sequence = TimeoutWithLongSkipSequence


# Player read slots

class PlayInEarlySlotSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 903, table=False)
        channel = 2 % N
        # Waves of 24 samples start on even rows, so their second word reads bank 1 with
        # 16 samples left
        for wave in range(4):
            bench.waves[(channel, wave)] = (wave, 24)
        plays = []
        for k in range(7):
            word = 40 + 10 * k
            plays.append(rm.play(8 * word, k % 4))
            plays.append(rm.play(8 * (word + 1) + 1 + k, (k + 1) % 4))
        bench.drive[channel] += plays
        env, prediction = await run_program(self, bench, "play_in_early_slot", end_word=140)
        started = sorted(s.sample for s in prediction.players[(0, channel)].starts)
        env.log.info(f"pulses started on samples {started}")
        assert started == [p.sample for p in plays], "the model drops a PLAY"


@pyuvm.test()
class play_in_early_slot(TopTest):
    """A PLAY on the second word of a running 24-sample pulse, at an offset above that
    pulse's, cuts the pulse short and reads its own word 0 in the early slot."""

    sequence = PlayInEarlySlotSequence


# Tone queue rules

class TwoSetFreqsOneWordSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 904, table=False)
        tone = 1
        bench.tone_extra[tone] += [(8 * 50 + 1, rm.set_freq(8 * 50 + 1, TONE_FREQ)),
                                   (8 * 50 + 4, rm.set_freq(8 * 50 + 4, rm.freq_word(0.125)))]
        bench.window(tone, 8 * 52 + 2, 16, state=1)
        bench.tone_extra[tone + 1] += [(8 * 60 + 3, rm.window(8 * 60 + 3, 8)), (8 * 60 + 3, rm.window(8 * 60 + 3, 12))]
        env, prediction = await run_program(self, bench, "two_set_freqs_one_word")
        illegal = counter_of(prediction, rm.COUNT_ILLEGAL)
        env.log.info(f"model ILLEGAL count {illegal}")
        assert illegal == 2


@pyuvm.test()
class two_set_freqs_one_word(TopTest):
    """Two SET_FREQs of one tone queue for one word, and two WINDOWs of another tone on
    one sample: the second of each pair is dropped with ILLEGAL."""

    sequence = TwoSetFreqsOneWordSequence


# Envelope access against playback

class EnvelopeAccessWhilePlayingSequence(TopSequence):
    async def body(self):
        bench = Bench(BUILD, 905, table=False)
        channel = 3 % N
        rng = rng_for(905)
        for wave in range(4):
            bench.waves[(channel, wave)] = (wave, 24)
        bench.drive[channel] += [rm.play(8 * (40 + 3 * k) + k % 2, k % 4) for k in range(40)]
        spare = 256
        rows = [smooth_envelope(rng, 8) for _ in range(6)]

        def access(index):
            async def action(env):
                writes = envelope_writes(channel, rows[index], first=spare + 8 * index)
                await env.write_many(writes)
                await read_many(env, [H.ETQ_ENV(channel, spare + 8 * index + k) for k in range(8)])
            return action

        for index in range(len(rows)):
            bench.at(50 + 12 * index, access(index))
        env, prediction = await run_program(self, bench, "envelope_access_while_playing", end_word=180)
        refused = sum(1 for response in env.write_resps if response[1] != rm.RESP_OKAY)
        env.log.info(f"{len(env.writes)} writes and {len(env.reads)} reads checked, {refused} writes refused")
        assert len(prediction.players[(0, channel)].starts) == 40


@pyuvm.test()
class envelope_access_while_playing(TopTest):
    """Envelope writes and reads of a channel while it plays a pulse in every third word,
    so that some wait for the bank. Every response and read value matches the model."""

    sequence = EnvelopeAccessWhilePlayingSequence


# Run control

class StartWhileStartHeldSequence(TopSequence):
    async def body(self):
        rng = rng_for(61)
        env = self.bench(AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, 600, [TONE_FREQ])}))
        await env.start()
        queue = drive_queue(LAST_CHANNEL)

        async def steps():
            writes = setup(rng, [LAST_CHANNEL], [0])
            writes += push_instr(queue, rm.play(8 * 30 + 2, 1))
            await env.write_burst(writes)
            # Write START again during the pre-roll of the run that the first one starts
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START), (H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(40)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_STOP), (H.ETQ_CTRL, H.ETQ_CTRL_START),
                                   (H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await read_many(env, [H.ETQ_STATUS])
            await env.cycles(rm.STOP_DRAIN + 40)
            await write_then_play(env, queue)
            prediction = await check_all(env, "start_while_start_held")
            env.log.info(f"model: {len(prediction.runs)} runs")
            assert len(prediction.runs) == 2

        await env.run(steps(), max_cycles=20000)


async def write_then_play(env, queue):
    await env.write_burst(push_instr(queue, rm.play(8 * 60 + 5, 2)))
    await env.until_word(80)


@pyuvm.test()
class start_while_start_held(TopTest):
    """START written again in the pre-roll, and twice while a STOP drains: the second
    START of the drain finds the first held, and exactly one run follows the drain."""

    sequence = StartWhileStartHeldSequence


# Resets and the register port

def offer(dut, write=None, read=None):
    """Drive a write, a read or both on the pins, with AW and W together."""
    if write is not None:
        dut.i_s_axil_awaddr.value = write[0]
        dut.i_s_axil_awprot.value = 0
        dut.i_s_axil_awvalid.value = 1
        dut.i_s_axil_wdata.value = write[1]
        dut.i_s_axil_wstrb.value = 0xF
        dut.i_s_axil_wvalid.value = 1
    if read is not None:
        dut.i_s_axil_araddr.value = read
        dut.i_s_axil_arprot.value = 0
        dut.i_s_axil_arvalid.value = 1


async def drop_when_taken(env, cycles=4):
    """Lower each valid once its ready is seen, then forget the master's stray responses."""
    dut = env.dut
    for _ in range(cycles):
        await RisingEdge(dut.i_clk)
        if _int(dut.o_s_axil_awready) == 1:
            dut.i_s_axil_awvalid.value = 0
        if _int(dut.o_s_axil_wready) == 1:
            dut.i_s_axil_wvalid.value = 0
        if _int(dut.o_s_axil_arready) == 1:
            dut.i_s_axil_arvalid.value = 0
    await env.cycles(3)
    env.axil.write_if.b_channel.clear()
    env.axil.read_if.r_channel.clear()


def check_epoch(env, epoch, log):
    """Outputs of an epoch against a model cut at the cycle before reset is asserted, as
    every port is held quiet from that cycle on: DAC words up to it, and records as a
    prefix with drops allowed."""
    horizon = epoch.last_cycle - 1
    model = BlockModel(BUILD, epoch.writes, env.adc, horizon, dac_stall=epoch.dac_stall, res_stall=True)
    received = {tone: [] for tone in range(BUILD.n_tones)}
    for frame in epoch.frames:
        data = bytes(frame.tdata)
        keep = list(frame.tkeep)
        for tone in range(BUILD.n_tones):
            if all(keep[16 * tone:16 * tone + 16]):
                record = rm.Record.unpack(int.from_bytes(data[16 * tone:16 * tone + 16], "little"))
                received[tone].append((env.edge_cycle.get(frame.sim_time_start), record))
    results = ResultScoreboard(log, BUILD, model.readout(), received, stalled=True)
    prediction = model.predict(results.observed)
    dac = DacScoreboard(log, prediction, env, first_cycle=epoch.first_cycle, last_cycle=horizon)
    starts = sum(len(p.starts) for p in prediction.players.values())
    log.info(f"before reset: {results.matched} records matched, {dac.compared} DAC samples compared up to"
             f" cycle {horizon}, {starts} pulses started")
    return [c.summary() for c in (Checker(log, "before reset"), results, dac)], starts


class ResetsAloneSequence(TopSequence):
    async def body(self):
        dut = self.dut
        rng = rng_for(62)
        words = 2000
        signals = {line: tone_signal(rng, words, [TONE_FREQ]) for line in range(BUILD.n_lines)}
        env = self.bench(AdcStimulus(BUILD.n_lines, signals))
        await env.start()
        channels = sorted({0, LAST_CHANNEL})
        tone_list = [0]
        kinds = ["pulse", "write", "read"]
        taken = {}

        async def release():
            dut.i_rst_n.value = 1
            offer(dut, write=(H.ETQ_IRQ_ENABLE, 0x3), read=H.ETQ_ID)
            await drop_when_taken(env)

        async def steps():
            for kind in kinds:
                writes = setup(rng, channels, tone_list) + traffic(channels, tone_list, 30, 120)
                await env.write_burst(writes)
                await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
                if kind == "pulse":
                    # Reset on a word with a pulse playing, found from the DAC port
                    await env.until_word(40)
                    playing = False
                    for _ in range(400):
                        await RisingEdge(dut.i_clk)
                        if any(_int(dut.o_dac_tdata) >> (128 * c) & ((1 << 128) - 1) for c in channels):
                            playing = True
                            break
                    assert playing, "no pulse seen on the DAC port by word 90"
                    taken[kind] = env.cycle
                    await env.reset(cycles=6, release=release)
                else:
                    # Reset in the cycle that offers the access's response
                    await env.until_word(60)
                    await RisingEdge(dut.i_clk)
                    if kind == "write":
                        offer(dut, write=(H.ETQ_IRQ_ENABLE, 0x1FF))
                    else:
                        offer(dut, read=H.ETQ_STATUS)
                    response = "o_s_axil_bvalid" if kind == "write" else "o_s_axil_rvalid"
                    for _ in range(40):
                        await FallingEdge(dut.i_clk)
                        if _int(getattr(dut, response)) == 1:
                            break
                        handshake = (_int(dut.o_s_axil_awready) == 1 and _int(dut.o_s_axil_wready) == 1
                                     if kind == "write" else _int(dut.o_s_axil_arready) == 1)
                        if handshake:
                            await RisingEdge(dut.i_clk)
                            dut.i_s_axil_awvalid.value = 0
                            dut.i_s_axil_wvalid.value = 0
                            dut.i_s_axil_arvalid.value = 0
                    assert _int(getattr(dut, response)) == 1, f"no {kind} response offered"
                    taken[kind] = env.cycle
                    await env.reset(cycles=6, release=release)
                env.log.info(f"reset {kind}: asserted after cycle {taken[kind]}, released in {env.reset_release}")
                await env.cycles(100)
                verdicts, starts = check_epoch(env, env.epochs[-1], env.log)
                assert all(verdicts), f"outputs before the reset with a {kind} differ from the model"
                assert starts > 0, f"the model plays no pulse before the reset with a {kind}"
            writes = setup(rng, channels, tone_list) + traffic(channels, tone_list, 20, 80)
            await env.write_burst(writes)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(110)
            prediction = await check_all(env, "resets_alone")
            env.log.info(f"clean run: {sum(len(p.starts) for p in prediction.players.values())} pulses")

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class resets_alone(TopTest):
    """Three resets, one while a pulse plays, one while a write response is offered and
    one while a read response is offered, each released with a write and a read offered in the first cycle
    after it. Each epoch and the run after the last reset match the model."""

    sequence = ResetsAloneSequence


class SplitWriteChannelsSequence(TopSequence):
    async def body(self):
        dut = self.dut
        env = self.bench()
        await env.start()

        async def split(addr, data, first, gap):
            await RisingEdge(dut.i_clk)
            if first == "aw":
                offer(dut, write=(addr, data))
                dut.i_s_axil_wvalid.value = 0
            else:
                offer(dut, write=(addr, data))
                dut.i_s_axil_awvalid.value = 0
            for _ in range(gap):
                await RisingEdge(dut.i_clk)
                if _int(dut.o_s_axil_awready) == 1:
                    dut.i_s_axil_awvalid.value = 0
                if _int(dut.o_s_axil_wready) == 1:
                    dut.i_s_axil_wvalid.value = 0
            if first == "aw":
                dut.i_s_axil_wvalid.value = 1
            else:
                dut.i_s_axil_awvalid.value = 1
            await drop_when_taken(env, cycles=6)

        async def steps():
            await split(H.ETQ_IRQ_ENABLE, 0x0F3, "aw", 3)
            await split(H.ETQ_TBL_MASK, 0x1234, "w", 5)
            await split(H.ETQ_IRQ_ENABLE, 0x101, "aw", 1)
            results = await read_many(env, [H.ETQ_IRQ_ENABLE, H.ETQ_TBL_MASK])
            env.log.info(f"read back {[(hex(d), r) for d, r in results]} after {len(env.writes)} split writes")
            assert len(env.writes) == 3, f"{len(env.writes)} writes seen, 3 offered"
            await check_all(env, "split_write_channels")

        await env.run(steps(), max_cycles=8000)


@pyuvm.test()
class split_write_channels(TopTest):
    """Write addresses and their data offered in different cycles, in both orders. Each
    write takes effect once both halves are taken, as the model reads them back."""

    sequence = SplitWriteChannelsSequence
